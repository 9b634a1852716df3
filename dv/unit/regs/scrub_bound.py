#!/usr/bin/env python3
# Scrub lap bounds of the register block

import sys
from functools import lru_cache

sys.setrecursionlimit(50000)

REG_SLOTS = 212
SHD_WORDS = 273
GAM_WORDS = 256

# An APB write takes three cycles and a read four
APB_GAP = 3
QUIET_GAP = 2000

READ, DECODE, WRITE = 0, 1, 2

# Worst cases over every placement of host accesses, from the interface specification
SPEC = {
    "register": {"lap_quiet": 424, "lap_busy": 636, "found_quiet": 425, "found_busy": 637},
    "shading": {"lap_quiet": 273, "lap_busy": 819, "found_quiet": 274, "found_busy": 818},
    "gamma": {"lap_quiet": 256, "lap_busy": 768, "found_quiet": 257, "found_busy": 767},
}
EXTRA_WORD = 1
PAUSE_EXTRA = 3


def host_choices(since, gap):
    """Host access or not in this cycle, and the new count of cycles since one."""
    yield 0, min(since + 1, gap)
    if since >= gap:
        yield 1, 1


def register_found(gap, single, extra):
    """Cycles from the acting cycle of the flip write to the step that reports it."""

    @lru_cache(maxsize=None)
    def worst(step, dist, armed, since, left, error):
        best = -1
        for host, next_since in host_choices(since, gap):
            options = []
            if step == READ:
                if host:
                    options = [(READ, dist, armed, next_since, left, error)]
                else:
                    options = [(DECODE, dist, armed or dist == 0, next_since, left - bad, bad)
                               for bad in ((0, 1) if left and dist else (0,))]
            elif step == DECODE:
                options = [(WRITE, dist, armed, next_since, left, error)]
            else:
                target = dist == 0 and armed
                write_back = (target and single) or error
                if write_back and host:
                    options = [(WRITE, dist, armed, next_since, left, error)]
                elif target:
                    options = [None]
                else:
                    next_dist = dist - 1 if dist else REG_SLOTS - 1
                    if not host and not write_back:
                        options = [(DECODE, next_dist, armed or next_dist == 0, next_since,
                                    left - bad, bad)
                                   for bad in ((0, 1) if left and next_dist else (0,))]
                    else:
                        options = [(READ, next_dist, armed, next_since, left, 0)]
            for option in options:
                cycles = 0 if option is None else worst(*option)
                best = max(best, cycles + 1)
        return best

    result = 0
    for dist in range(REG_SLOTS):
        # The flip write takes the working RAM in cycle 0
        result = max(result, worst(READ, dist, False, 1, extra, 0))
        result = max(result, worst(WRITE, dist, False, 1, extra, 0))
        previous = dist - 1 if dist else REG_SLOTS - 1
        result = max(result, worst(READ, previous, False, 1, extra, 0))
    return result


def register_lap(gap):
    """Longest time between two visits of one slot, every slot clean."""

    @lru_cache(maxsize=None)
    def worst(step, dist, since):
        best = -1
        for host, next_since in host_choices(since, gap):
            if step == READ:
                cycles = worst(READ if host else DECODE, dist, next_since)
            elif step == DECODE:
                cycles = worst(WRITE, dist, next_since)
            elif dist == 0:
                cycles = 0
            else:
                cycles = worst(READ if host else DECODE, dist - 1, next_since)
            best = max(best, cycles + 1)
        return best

    # A clean step ends without a chained read only when the host took the RAM
    if gap == QUIET_GAP:
        return worst(DECODE, REG_SLOTS - 1, 2)
    starts = [worst(DECODE, REG_SLOTS - 1, since) for since in range(2, gap + 1)]
    starts.append(worst(READ, REG_SLOTS - 1, 1))
    return max(starts)


def table_found(words, gap, extra, pauses):
    """Cycles from the acting cycle of the flip write to the step that reports it."""

    @lru_cache(maxsize=None)
    def worst(reading, dist, armed, since, left, error, pause_left):
        best = -1
        for host, next_since in host_choices(since, gap):
            for pause in ((0, 1) if pause_left else (0,)):
                options = []
                if not reading:
                    if pause:
                        options = [(0, dist, armed, gap, left, error, pause_left - 1)]
                    elif host:
                        options = [(0, dist, armed, next_since, left, error, pause_left)]
                    else:
                        options = [(1, dist, armed or dist == 0, next_since, left - bad, bad,
                                    pause_left)
                                   for bad in ((0, 1) if left and dist else (0,))]
                elif host:
                    options = [(0, dist, armed, gap if pause else next_since, left, error,
                                pause_left - pause)]
                elif dist == 0 and armed:
                    options = [None]
                else:
                    next_dist = dist - 1 if dist else words - 1
                    if error or pause:
                        options = [(0, next_dist, armed, gap if pause else next_since, left, 0,
                                    pause_left - pause)]
                    else:
                        options = [(1, next_dist, next_dist == 0, next_since, left - bad, bad,
                                    pause_left)
                                   for bad in ((0, 1) if left and next_dist else (0,))]
                for option in options:
                    cycles = 0 if option is None else worst(*option)
                    best = max(best, cycles + 1)
        return best

    # The flip write drops or blocks the step of cycle 0
    return max(worst(0, dist, False, 1, extra, 0, pauses) for dist in range(words))


def table_lap(words, gap):
    """Longest time between two visits of one address, every word clean."""

    @lru_cache(maxsize=None)
    def worst(reading, dist, since):
        best = -1
        for host, next_since in host_choices(since, gap):
            if not reading:
                cycles = worst(0 if host else 1, dist, next_since)
            elif host:
                cycles = worst(0, dist, next_since)
            elif dist == 0:
                cycles = 0
            else:
                cycles = worst(1, dist - 1, next_since)
            best = max(best, cycles + 1)
        return best

    # A visit without a host access chains the read of the next address
    if gap == QUIET_GAP:
        return worst(1, words - 1, 2)
    return max(worst(1, words - 1, since) for since in range(2, gap + 1))


def main():
    failures = 0
    found = {}

    def compare(name, figure, value):
        nonlocal failures
        expected = SPEC[name][figure]
        status = "ok" if value == expected else "MISMATCH"
        if value != expected:
            failures += 1
        print(f"  {name:9s} {figure:12s} computed {value:4d}, specified {expected:4d}  {status}")

    print("scrub_bound: register scrubber")
    compare("register", "lap_quiet", register_lap(QUIET_GAP))
    compare("register", "lap_busy", register_lap(APB_GAP))
    quiet = max(register_found(QUIET_GAP, single, 0) for single in (True, False))
    busy = max(register_found(APB_GAP, single, 0) for single in (True, False))
    compare("register", "found_quiet", quiet)
    compare("register", "found_busy", busy)
    found["register"] = busy

    for name, words in (("shading", SHD_WORDS), ("gamma", GAM_WORDS)):
        print(f"scrub_bound: {name} table scrubber")
        compare(name, "lap_quiet", table_lap(words, QUIET_GAP))
        compare(name, "lap_busy", table_lap(words, APB_GAP))
        compare(name, "found_quiet", table_found(words, QUIET_GAP, 0, 0))
        busy = table_found(words, APB_GAP, 0, 0)
        compare(name, "found_busy", busy)
        found[name] = busy

    # Other words written back in the same lap
    print("scrub_bound: other words written back in the lap")
    for extra in (1, 2):
        values = {
            "register": max(register_found(APB_GAP, single, extra) for single in (True, False)),
            "shading": table_found(SHD_WORDS, APB_GAP, extra, 0),
            "gamma": table_found(GAM_WORDS, APB_GAP, extra, 0),
        }
        for name, value in values.items():
            added = value - found[name]
            ok = added <= EXTRA_WORD * extra
            failures += 0 if ok else 1
            print(f"  {name:9s} {extra} words add {added} cycles (at most {EXTRA_WORD * extra})"
                  f"  {'ok' if ok else 'MISMATCH'}")

    # A pass that stops a table scrubber, its own length not counted
    print("scrub_bound: one pass stopping a table scrubber")
    for name, words in (("shading", SHD_WORDS), ("gamma", GAM_WORDS)):
        added = table_found(words, APB_GAP, 0, 1) - found[name]
        ok = added <= PAUSE_EXTRA
        failures += 0 if ok else 1
        print(f"  {name:9s} adds {added} cycles besides its length (at most {PAUSE_EXTRA})"
              f"  {'ok' if ok else 'MISMATCH'}")

    if failures:
        print(f"scrub_bound: {failures} figures differ")
        return 1
    print("scrub_bound: every figure matches")
    return 0


if __name__ == "__main__":
    sys.exit(main())
