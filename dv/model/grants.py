import heapq

from . import defs

MTU = defs.MTU
ACTIVE_SIZE = 8
ARRIVAL_MOD = 1 << defs.value("ARRIVAL_W")


def order(message):
    return (message.length - message.grant - 1, message.arrival)


class GrantScheduler:
    def __init__(self, get_config, send_grant):
        # the owner may swap its configuration after construction
        self.get_config = get_config
        self.send_grant = send_grant
        self.active = []
        self.waiting = []
        self.arrivals = 0
        self.history = []

    @property
    def config(self):
        return self.get_config()

    def scheduled(self, length):
        return length > self.config.unsched_bytes

    def granted_set(self):
        return tuple((m.arrival, m.length, m.grant) for m in self.active)

    def members(self):
        return self.active + [entry[2] for entry in self.waiting]

    # events, in the order the receiver applies them

    def new(self, message):
        message.arrival = self.arrivals
        self.arrivals = (self.arrivals + 1) % ARRIVAL_MOD
        decided = []
        if len(self.active) < ACTIVE_SIZE:
            self._activate(message, decided)
        else:
            largest = max(self.active, key=order)
            if order(message) < order(largest):
                self.active.remove(largest)
                heapq.heappush(self.waiting, (order(largest), largest.arrival, largest))
                self._activate(message, decided)
            else:
                heapq.heappush(self.waiting, (order(message), message.arrival, message))
        self._settle(decided)

    def data(self, message):
        decided = []
        if message in self.active and self._decide(message):
            decided.append(message)
        self._settle(decided)

    def done(self, message):
        if message in self.active:
            self.active.remove(message)
        else:
            self.waiting = [entry for entry in self.waiting if entry[2] is not message]
            heapq.heapify(self.waiting)
        self._settle([])

    # decisions

    def _activate(self, message, decided):
        self.active.append(message)
        if self._decide(message):
            decided.append(message)

    def _decide(self, message):
        # with the granted bytes all in, the target lies a packet or more past the grant offset, whatever the registers
        window = max(self.config.grant_window, MTU)
        step = min(self.config.grant_quantum, window - window % MTU)
        target = min(message.length, message.received + window)
        if target != message.length:
            target -= target % MTU
        if target <= message.grant:
            return False
        if target < message.grant + step and target != message.length:
            return False
        message.previous_grant = message.grant
        message.previous_priority = message.grant_priority
        message.grant = target
        return True

    def _settle(self, decided):
        while True:
            self.active.sort(key=order)
            for message in decided:
                rank = self.active.index(message)
                message.grant_priority = max(0, self.config.prio_split - 1 - rank)
                self.send_grant(message)
            decided = []

            # fully granted messages leave, the smallest waiting ones take their places
            self.active = [m for m in self.active if m.grant < m.length]
            while len(self.active) < ACTIVE_SIZE and self.waiting:
                _, _, message = heapq.heappop(self.waiting)
                self._activate(message, decided)
            if not decided:
                break
        self.active.sort(key=order)
        self.history.append(self.granted_set())
