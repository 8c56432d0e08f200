[tasks]
free_list free_list_group
owners owners_group
counts counts_group
reader reader_group
cover

[options]
free_list: mode bmc
free_list: depth 16
owners: mode bmc
owners: depth 16
counts: mode bmc
counts: depth 15
reader: mode bmc
reader: depth 18
cover: mode cover
cover: depth 22
multiclock off
# The owners task needs about 3 minutes of solver time, but took 24 minutes
# on a machine loaded to 25 on 8 cores, so the limit leaves room for that.
timeout 2400

[engines]
free_list: smtbmc bitwuzla
owners: smtbmc yices
counts: smtbmc bitwuzla
reader: smtbmc yices
cover: smtbmc yices

[script]
# The whole set of properties is too slow for one solver run, so each bounded
# task checks one group of them.
free_list_group: read_slang --blackboxed-module fakeram7_256x256 -G CELLS=8 -G FEEDS=2 -G PROPERTIES=1 --top gft_feed_store_formal gft_feed_pkg.sv gft_fifo.sv gft_ram_sp.sv gft_ram_1r1w.sv fakeram7_256x256.sv gft_feed_store_list_control.sv gft_feed_store_list_bank.sv gft_feed_store_list.sv gft_feed_store_count.sv gft_feed_store_writer.sv gft_feed_store_reader.sv gft_feed_store_ram.sv gft_feed_store.sv gft_feed_store_formal.sv
owners_group: read_slang --blackboxed-module fakeram7_256x256 -G CELLS=8 -G FEEDS=2 -G PROPERTIES=2 --top gft_feed_store_formal gft_feed_pkg.sv gft_fifo.sv gft_ram_sp.sv gft_ram_1r1w.sv fakeram7_256x256.sv gft_feed_store_list_control.sv gft_feed_store_list_bank.sv gft_feed_store_list.sv gft_feed_store_count.sv gft_feed_store_writer.sv gft_feed_store_reader.sv gft_feed_store_ram.sv gft_feed_store.sv gft_feed_store_formal.sv
counts_group: read_slang --blackboxed-module fakeram7_256x256 -G CELLS=8 -G FEEDS=2 -G PROPERTIES=3 --top gft_feed_store_formal gft_feed_pkg.sv gft_fifo.sv gft_ram_sp.sv gft_ram_1r1w.sv fakeram7_256x256.sv gft_feed_store_list_control.sv gft_feed_store_list_bank.sv gft_feed_store_list.sv gft_feed_store_count.sv gft_feed_store_writer.sv gft_feed_store_reader.sv gft_feed_store_ram.sv gft_feed_store.sv gft_feed_store_formal.sv
reader_group: read_slang --blackboxed-module fakeram7_256x256 -G CELLS=8 -G FEEDS=2 -G PROPERTIES=4 --top gft_feed_store_formal gft_feed_pkg.sv gft_fifo.sv gft_ram_sp.sv gft_ram_1r1w.sv fakeram7_256x256.sv gft_feed_store_list_control.sv gft_feed_store_list_bank.sv gft_feed_store_list.sv gft_feed_store_count.sv gft_feed_store_writer.sv gft_feed_store_reader.sv gft_feed_store_ram.sv gft_feed_store.sv gft_feed_store_formal.sv
cover: read_slang --blackboxed-module fakeram7_256x256 -G CELLS=8 -G FEEDS=2 -G PROPERTIES=0 --top gft_feed_store_formal gft_feed_pkg.sv gft_fifo.sv gft_ram_sp.sv gft_ram_1r1w.sv fakeram7_256x256.sv gft_feed_store_list_control.sv gft_feed_store_list_bank.sv gft_feed_store_list.sv gft_feed_store_count.sv gft_feed_store_writer.sv gft_feed_store_reader.sv gft_feed_store_ram.sv gft_feed_store.sv gft_feed_store_formal.sv
hierarchy -top gft_feed_store_formal
proc
flatten
# At 8 cells the data RAM is still a macro. Ownership never reads the data,
# so the macro is cut out and its read data left free.
delete t:fakeram7_256x256
setundef -undriven -anyseq
# The link and queue arrays go to flops, which the SMT back end needs when
# one array has several write ports. The queue flops are then split so that
# their unused data bits drop out.
memory_map
opt_clean
splitcells
opt_clean
splitcells
opt_clean

[files]
../../rtl/feed/gft_feed_pkg.sv
../../rtl/common/gft_fifo.sv
../../rtl/common/gft_ram_sp.sv
../../rtl/common/gft_ram_1r1w.sv
../../rtl/common/models/fakeram7_256x256.sv
../../rtl/feed/gft_feed_store_list_control.sv
../../rtl/feed/gft_feed_store_list_bank.sv
../../rtl/feed/gft_feed_store_list.sv
../../rtl/feed/gft_feed_store_count.sv
../../rtl/feed/gft_feed_store_writer.sv
../../rtl/feed/gft_feed_store_reader.sv
../../rtl/feed/gft_feed_store_ram.sv
../../rtl/feed/gft_feed_store.sv
gft_feed_store_formal.sv
