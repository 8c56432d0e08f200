"""Register writes placed in an exact cycle of the testbench loop."""


class ExactWrite:
    """One register write driven and watched from the testbench's own cycle loop.

    tb.write sees the handshake from a coroutine of its own, which may run before or after
    the cycle loop at an edge, so its cycle is known only to one either way.
    """

    def __init__(self, tb, address, value, at):
        self.tb = tb
        self.address = address
        self.value = value
        self.at = at
        self.taken = {"aw": None, "w": None}
        self.response = None
        self.drive_next = tb._drive_next
        self.sample = tb._sample
        tb._drive_next = self._drive
        tb._sample = self._watch
        tb.axi_busy_w = True

    def _drive(self, cycle):
        self.drive_next(cycle)
        if cycle == self.at:
            dut = self.tb.dut
            dut.host_toe_awaddr.value = self.address
            dut.host_toe_wdata.value = self.value
            dut.host_toe_wstrb.value = 0xF
            dut.host_toe_awvalid.value = 1
            dut.host_toe_wvalid.value = 1
            dut.host_toe_bready.value = 1

    def _watch(self, cycle):
        self.sample(cycle)
        if cycle < self.at or self.response is not None:
            return
        dut = self.tb.dut
        for channel, ready, valid in (("aw", dut.toe_host_awready, dut.host_toe_awvalid),
                                      ("w", dut.toe_host_wready, dut.host_toe_wvalid)):
            if self.taken[channel] is None and int(ready.value):
                self.taken[channel] = cycle
                valid.value = 0
        if None not in self.taken.values() and int(dut.toe_host_bvalid.value):
            self.response = cycle
            dut.host_toe_bready.value = 0
            self.tb._drive_next = self.drive_next
            self.tb._sample = self.sample
            self.tb.axi_busy_w = False

    @property
    def handshake(self):
        return max(self.taken.values())
