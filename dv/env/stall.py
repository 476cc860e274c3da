from model import defs


class InputStall:
    """Holds the engine's outputs back so that its receive input stops taking headers, and drops what the
    downlink delivers while the input is not ready, as the receive neighbour does."""

    def __init__(self, tb):
        self.tb = tb
        self.holding = False
        self.dropping = False
        self.dropped = []
        self.low_since = None
        self.low_runs = []
        self._push = tb.rx.push
        tb.rx.push = self.push
        tb.cycle_hooks.append(self.watch)

    def input_ready(self):
        return str(self.tb.dut.s_axis_rx_hdr_tready.value) == "1"

    def start(self):
        self.saved = (self.tb.rx.ready.percent, self.tb.tx.hdr_ready.percent)
        self.tb.rx.ready.percent = 0
        self.tb.tx.hdr_ready.percent = 0
        self.holding = True
        self.dropping = True

    def stop(self):
        self.tb.rx.ready.percent, self.tb.tx.hdr_ready.percent = self.saved
        self.holding = False

    def push(self, packet):
        if self.dropping and not self.input_ready():
            self.dropped.append((self.tb.cycle, packet))
            return
        self._push(packet)

    def watch(self, cycle):
        ready = self.input_ready()
        if not ready and self.low_since is None and self.dropping:
            self.low_since = cycle
        if ready and self.low_since is not None:
            self.low_runs.append((self.low_since, cycle))
            self.low_since = None
        if ready and not self.holding:
            self.dropping = False

    def dropped_bytes(self):
        return sum(len(packet.payload) for _, packet in self.dropped)

    def longest_low(self):
        return max((end - start for start, end in self.low_runs), default=0)

    def dropped_data(self):
        return [packet.header for _, packet in self.dropped if packet.header.type == defs.DATA]
