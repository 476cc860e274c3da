"""Receive-side grant decisions replayed in event order, with the inbound side's answers to promotion reads."""
import heapq
from dataclasses import dataclass

MTU = 4096
ACTIVE_ENTRIES = 8

NEW, DATA, DONE = "NEW", "DATA", "DONE"


@dataclass
class Entry:
    slot: int
    arrival: int
    length: int
    received: int
    grant: int

    @property
    def key(self):
        return self.length - self.grant - 1

    def order(self):
        return (self.key, self.arrival)

    def identity(self):
        return (self.slot, self.arrival)


@dataclass
class Answer:
    slot: int
    arrival: int
    match: bool
    length: int
    received: int
    grant: int


class ModelMismatch(Exception):
    pass


class GrantReference:
    def __init__(self, window, quantum, prio_split):
        self.window = window
        self.quantum = quantum
        self.prio_split = prio_split
        self.active = []
        self.waiting = []
        self.decided = {}
        self.priorities = {}
        self.answers = []
        self.answer_index = 0

    def rank_priority(self, rank):
        return max(0, self.prio_split - 1 - rank)

    def paced_window(self):
        return max(self.window, MTU)

    def step(self):
        window = self.paced_window()
        return min(self.quantum, window - window % MTU)

    def target(self, entry):
        target = min(entry.length, entry.received + self.paced_window())
        if target != entry.length:
            target -= target % MTU
        return target

    def decide(self, entry):
        target = self.target(entry)
        if target > entry.grant and (target >= entry.grant + self.step() or target == entry.length):
            entry.grant = target
            self.decided.setdefault(entry.identity(), set()).add(target)
            return True
        return False

    def find(self, slot, arrival):
        for entry in self.active:
            if entry.identity() == (slot, arrival):
                return entry
        return None

    def place(self, entry):
        self.active.append(entry)
        self.active.sort(key=Entry.order)
        self.note_ranks()

    def note_ranks(self):
        for rank, entry in enumerate(self.active):
            self.priorities.setdefault(entry.identity(), set()).add(self.rank_priority(rank))

    def admit(self, entry):
        """Grant decision for a message entering the active set, then place it unless fully granted."""
        self.decide(entry)
        if entry.grant == entry.length:
            self.priorities.setdefault(entry.identity(), set()).add(self.rank_priority(0))
            self.note_ranks()
        else:
            self.place(entry)

    def next_answer(self, slot, arrival):
        if self.answer_index >= len(self.answers):
            raise ModelMismatch(f"no promotion read was issued for slot {slot} arrival {arrival}")
        answer = self.answers[self.answer_index]
        self.answer_index += 1
        if (answer.slot, answer.arrival) != (slot, arrival):
            raise ModelMismatch(
                f"promotion read of slot {answer.slot} arrival {answer.arrival}, "
                f"expected the minimum slot {slot} arrival {arrival}")
        return answer

    def refill(self):
        while len(self.active) < ACTIVE_ENTRIES and self.waiting:
            key, arrival, slot = heapq.heappop(self.waiting)
            answer = self.next_answer(slot, arrival)
            if not answer.match:
                continue
            entry = Entry(slot, arrival, answer.length, answer.received, answer.length - 1 - key)
            if answer.grant < entry.grant:
                self.decided.setdefault(entry.identity(), set()).add(entry.grant)
            self.admit(entry)

    def event(self, kind, slot, arrival, length=0, received=0, grant=0):
        if kind == NEW:
            entry = Entry(slot, arrival, length, received, grant)
            if len(self.active) < ACTIVE_ENTRIES:
                self.admit(entry)
            elif entry.order() < self.active[-1].order():
                demoted = self.active.pop()
                heapq.heappush(self.waiting, (demoted.key, demoted.arrival, demoted.slot))
                self.admit(entry)
            else:
                heapq.heappush(self.waiting, (entry.key, entry.arrival, entry.slot))
        elif kind == DATA:
            entry = self.find(slot, arrival)
            if entry is not None:
                self.active.remove(entry)
                entry.received = max(entry.received, received)
                self.admit(entry)
        elif kind == DONE:
            entry = self.find(slot, arrival)
            if entry is not None:
                self.active.remove(entry)
                self.note_ranks()
        else:
            raise ModelMismatch(f"unknown event {kind}")
        self.refill()

    def snapshot(self):
        return [(e.slot, e.arrival, e.length, e.received, e.grant) for e in self.active]
