# Self-test helpers

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, ".."))
sys.path.insert(0, os.path.join(HERE, "..", "..", "gen"))


class Checker:
    """Counts checks and failures and prints each failure."""

    def __init__(self, name):
        self.name = name
        self.checks = 0
        self.failures = 0

    def check(self, condition, message):
        self.checks += 1
        if not condition:
            self.failures += 1
            print(f"FAIL: {message}", flush=True)

    def finish(self):
        print(f"{self.name}: {self.checks} checks, {self.failures} failed")
        if self.failures or not self.checks:
            sys.exit(1)
        print("PASS")
        sys.exit(0)
