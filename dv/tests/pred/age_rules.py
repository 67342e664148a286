#!/usr/bin/env python3
"""Steps the tagged-table update rules of the specification over the aging gadget of tb_pred.

Y and X share one entry in each of T1 to T4, each has its own base row, and every pass's update
is seen by the next pass. Prints the aging counts from a clean start and the share of random
start states (base counters, foreign entries) that still age u in T1, T2 and T3.
"""
import random

# Per conditional slot in block order: (period, pattern), bit n taken on the n-th execution
Y_SLOTS = [(12, 0x3C0)]
X_SLOTS = [(12, 0xD09), (6, 0x24)]
# Two visits of 48 rounds, each round one pass of Y or X
ORDER = ["Y"] * 4 + ["X"] * 2
PASSES = 96
TABLES = 4


class Entry:
    def __init__(self, tag=None, u=0):
        self.tag = tag
        self.v = [0] * 16
        self.c = [0] * 16
        self.u = u


def run(start=None):
    tables = [Entry() for _ in range(TABLES)]
    base = {"Y": [1] * 16, "X": [1] * 16}
    if start is not None:
        for t in range(TABLES):
            if start.random() < 0.5:
                tables[t] = Entry("foreign", start.randint(0, 3))
        for block in base:
            base[block] = [start.randint(0, 3) for _ in range(16)]
    counts = {"Y": [0] * len(Y_SLOTS), "X": [0] * len(X_SLOTS)}
    aged = [0] * TABLES

    for block in (ORDER * PASSES)[:PASSES]:
        slots = Y_SLOTS if block == "Y" else X_SLOTS
        counters = base[block]
        hit = [entry.tag == block for entry in tables]

        def matching(slot, below):
            for t in range(below - 1, 0, -1):
                if hit[t - 1] and tables[t - 1].v[slot]:
                    return t
            return 0

        def predicts(slot, t):
            return counters[slot] >= 2 if t == 0 else tables[t - 1].c[slot] >= 4

        # Lookup
        provider, alternate, direction = [], [], []
        for slot in range(len(slots)):
            p = matching(slot, TABLES + 1)
            a = matching(slot, p) if p else 0
            d = predicts(slot, p)
            if p and tables[p - 1].c[slot] in (3, 4) and tables[p - 1].u == 0:
                d = predicts(slot, a)
            provider.append(p)
            alternate.append(a)
            direction.append(d)

        # Outcomes up to the exit
        outcome = []
        for slot, (period, pattern) in enumerate(slots):
            taken = (pattern >> (counts[block][slot] % period)) & 1
            counts[block][slot] += 1
            outcome.append(taken)
            if taken:
                break

        # Issue rule
        due = False
        for slot, o in enumerate(outcome):
            p = provider[slot]
            due |= direction[slot] != o
            if p == 0:
                due |= counters[slot] != (3 if o else 0)
            else:
                entry = tables[p - 1]
                due |= entry.c[slot] != (7 if o else 0)
                own = entry.c[slot] >= 4
                if own != predicts(slot, alternate[slot]):
                    due |= (own == o and entry.u != 3) or (own != o and entry.u != 0)
        if not due:
            continue

        # Counter and u steps
        for slot, o in enumerate(outcome):
            p = provider[slot]
            own = predicts(slot, p)
            if p == 0:
                counters[slot] = min(3, counters[slot] + 1) if o else max(0, counters[slot] - 1)
                continue
            entry = tables[p - 1]
            other = predicts(slot, alternate[slot])
            entry.c[slot] = min(7, entry.c[slot] + 1) if o else max(0, entry.c[slot] - 1)
            if own != other:
                entry.u = min(3, entry.u + 1) if own == o else max(0, entry.u - 1)

        # One allocation for the lowest missed slot
        missed = [slot for slot, o in enumerate(outcome) if direction[slot] != o]
        if not missed or provider[missed[0]] >= TABLES:
            continue
        slot = missed[0]
        above = range(provider[slot], TABLES)
        merge = next((t for t in above if hit[t]), None)
        fresh = next((t for t in above if tables[t].u == 0), None)
        if merge is not None:
            tables[merge].v[slot] = 1
            tables[merge].c[slot] = 4 if outcome[slot] else 3
        elif fresh is not None:
            tables[fresh] = Entry(block)
            tables[fresh].v[slot] = 1
            tables[fresh].c[slot] = 4 if outcome[slot] else 3
        else:
            for t in above:
                tables[t].u -= 1
                aged[t] += 1
    return aged


if __name__ == "__main__":
    print("clean start, u aged in T1 to T4:", run())
    trials = 500
    good = sum(1 for n in range(trials) if min(run(random.Random(n))[:3]) >= 1)
    print(f"random starts aging T1, T2 and T3: {good} of {trials}")
