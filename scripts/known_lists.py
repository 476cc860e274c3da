"""Read the machine-read lists of the known-issues file, refusing any line that is not in their form."""
import pathlib
import re

FAILING_TESTS = "Failing tests"
ACCEPTED_BINS = "Cover bins accepted as unhit"
WAIVED_SURVIVORS = "Waived mutant survivors"

BIN_NAME = r"c_[A-Za-z0-9_]+|cover-[A-Za-z0-9_.-]+"
MUTANT_NAME = r"M\d+"


class ListError(Exception):
    pass


def section(path, title):
    # a heading is a line underlined with - or = at least as long as it
    lines = pathlib.Path(path).read_text().splitlines()
    headings = [index for index in range(len(lines) - 1)
                if lines[index].strip() and re.fullmatch(r"(-+|=+)", lines[index + 1])
                and len(lines[index + 1]) >= len(lines[index])]
    starts = [index for index in headings if lines[index] == title]
    if len(starts) != 1:
        raise ListError(f"{path}: {len(starts)} sections '{title}', expected one")
    start = starts[0] + 2
    end = min([index for index in headings if index > starts[0]], default=len(lines))
    return [(number + 1, lines[number]) for number in range(start, end)]


def failing_tests(path):
    # only the first column of the table names a target, and every row needs a reason
    targets = []
    header = False
    state = "directive"
    for number, text in section(path, FAILING_TESTS):
        if not text.strip():
            continue
        row = re.fullmatch(r"   \* - (.*)", text)
        if state == "directive" and text == ".. list-table::":
            state = "options"
        elif state == "options" and re.fullmatch(r"   :[a-z-]+:.*", text):
            continue
        elif state in ("options", "reason", "text") and row:
            if state == "reason":
                raise ListError(f"{path}:{number}: the failing-tests row above has no reason")
            cell = re.fullmatch(r"``(test-[A-Za-z0-9_.-]+)``", row.group(1))
            if state == "options" and row.group(1) != "Test target":
                raise ListError(f"{path}:{number}: failing-tests header is not 'Test target'")
            if state != "options" and not cell:
                raise ListError(f"{path}:{number}: first column is not one test target: {text.strip()}")
            if cell:
                targets.append(cell.group(1))
            header = True
            state = "reason"
        elif state == "reason" and re.fullmatch(r"     - \S.*", text):
            state = "text"
        elif state == "text" and re.fullmatch(r"       \S.*", text):
            continue
        else:
            raise ListError(f"{path}:{number}: unreadable line in '{FAILING_TESTS}': {text.strip()}")
    if state == "reason":
        raise ListError(f"{path}: last failing-tests row has no reason")
    if not header:
        raise ListError(f"{path}: '{FAILING_TESTS}' holds no table")
    return named_once(path, FAILING_TESTS, targets)


def plain_list(path, title, pattern):
    # "None." alone, or items "- ``name``: reason" with indented continuation lines
    names = []
    empty = False
    for number, text in section(path, title):
        if not text.strip():
            continue
        item = re.fullmatch(rf"- ``({pattern})``: \S.*", text)
        if text == "None." and not names and not empty:
            empty = True
        elif item and not empty:
            names.append(item.group(1))
        elif names and re.fullmatch(r"  \S.*", text):
            continue
        else:
            raise ListError(f"{path}:{number}: unreadable line in '{title}': {text.strip()}")
    if not names and not empty:
        raise ListError(f"{path}: '{title}' is empty, write None.")
    return named_once(path, title, names)


def named_once(path, title, names):
    repeated = sorted({name for name in names if names.count(name) > 1})
    if repeated:
        raise ListError(f"{path}: '{title}' names {' '.join(repeated)} more than once")
    return set(names)


def accepted_bins(path):
    return plain_list(path, ACCEPTED_BINS, BIN_NAME)


def waived_survivors(path):
    return plain_list(path, WAIVED_SURVIVORS, MUTANT_NAME)
