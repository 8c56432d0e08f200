// The synthesized feed netlist with the cell and macro models, listed by make gate-feed
-f build/gate-feed/netlist.f
