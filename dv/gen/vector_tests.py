# Command line and test loop of the vector generators

import argparse
import os
import shutil


def parser(description, outdir_help=None):
    """Arguments that every generator takes: the vector folder and --only."""
    arguments = argparse.ArgumentParser(description=description)
    arguments.add_argument("outdir", help=outdir_help)
    arguments.add_argument("--only", help="write one test's vectors")
    return arguments


def write_tests(tests, outdir, only=None):
    """Write each test's vectors into its own folder; returns the exit code."""
    failed = []
    for name, write in tests.items():
        if only and name != only:
            continue
        print(f"vectors for {name}", flush=True)
        directory = os.path.join(outdir, name)

        # Start from an empty folder so that no stale expectation survives a failure
        shutil.rmtree(directory, ignore_errors=True)
        os.makedirs(directory)
        try:
            write(directory)
        except Exception as error:  # noqa: BLE001
            print(f"  FAIL {name}: {type(error).__name__}: {error}")
            failed.append(name)
    if failed:
        print(f"no expected data for {len(failed)} tests: {' '.join(failed)}")
        return 1
    return 0
