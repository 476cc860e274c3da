#!/usr/bin/env python3
"""Collect the verdict of every test target; unexpected failures fail the run, listed known failures do not."""
import pathlib
import sys

import known_lists


def main(build, known_file, targets):
    # only a target in the first column of the failing-tests table may fail without failing the run
    try:
        known = known_lists.failing_tests(known_file)
    except known_lists.ListError as error:
        sys.exit(f"test summary: {error}")
    passed, failed, unexpected = [], [], []
    for target in targets:
        verdict_file = pathlib.Path(build) / target / "verdict"
        verdict = verdict_file.read_text().split("\n", 1)[0] if verdict_file.exists() else "MISSING"
        if verdict == "PASS":
            passed.append(target)
        else:
            failed.append(target)
            if target not in known:
                unexpected.append(target)
    for target in failed:
        note = "known issue" if target in known else "UNEXPECTED"
        print(f"failed: {target} ({note})")
    print(f"{len(passed)} passed, {len(failed)} failed")
    if unexpected:
        sys.exit(1)


if __name__ == "__main__":
    main(sys.argv[1], sys.argv[2], sys.argv[3:])
