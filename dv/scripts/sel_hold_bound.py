#!/usr/bin/env python3
"""Worst buffered-write count of lk_bp_sel_table at a lookup that holds a bank.

Searches every state of one bank under the contract lk_hist and lk_bp_sel give the table:
lookups go only without the hold, except a restart read and, in the next cycle unless another
redirect comes, the restart pair; each lookup makes at most one P2 write two cycles later, and a
redirect drops the P2 writes of its cycle and the next; the update queue writes at most once a
cycle, and with the update queue held it writes only in cycles without the hold. Every write and every read is in one bank under another key, which is the worst case,
since other banks drain on their own and a merge only lowers the count. The bank drains one
entry in a cycle without a read. The update-queue writes are limited to N from the last cycle
without the hold on, and the table gives the worst count for each N.
"""

import argparse

CAP = 16


def worst(hold_at, count_incoming, updates, horizon, queue_held=False):
    # buffered, incoming, lookup in P1, lookup in P2, restart read last cycle, update writes
    start = (0, 0, 0, 0, 0, 0)
    frontier = {start}
    seen = {start}
    result = 0
    for _ in range(horizon):
        following = set()
        for buffered, incoming, in_p1, in_p2, restarted, used in frontier:
            hold = buffered + (incoming if count_incoming else 0) >= hold_at
            if not hold:
                used = 0
            for redirect in (0, 1):
                if redirect:
                    reads = [("restart", 1)]
                elif restarted:
                    reads = [("pair", 1), ("pair", 0)]
                else:
                    reads = [("none", 0)]
                    if not hold:
                        reads += [("lookup", 1), ("lookup", 0)]
                for kind, busy in reads:
                    free = used < updates and not (queue_held and hold)
                    for update in (0, 1) if free else (0,):
                        for p2_write in (0, 1) if in_p2 and not redirect else (0,):
                            if busy:
                                result = max(result, buffered)
                            drain = 1 if not busy and buffered > 0 else 0
                            state = (min(buffered - drain + incoming, CAP), update + p2_write,
                                     int(kind in ("lookup", "pair")),
                                     int(bool(in_p1 and not redirect)), redirect, used + update)
                            if state not in seen:
                                seen.add(state)
                                following.add(state)
        frontier = following
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--hold-at", type=int, default=3)
    parser.add_argument("--updates", type=int, default=3)
    parser.add_argument("--horizon", type=int, default=50)
    args = parser.parse_args()
    print("update-queue writes  hold from buffered  hold from buffered and incoming")
    for updates in range(args.updates + 1):
        print(f"{updates:19d}  {worst(args.hold_at, False, updates, args.horizon):18d}"
              f"  {worst(args.hold_at, True, updates, args.horizon):31d}")
    held = worst(args.hold_at, True, CAP, args.horizon, queue_held=True)
    print(f"update queue held too, hold from buffered and incoming: {held}")


if __name__ == "__main__":
    main()
