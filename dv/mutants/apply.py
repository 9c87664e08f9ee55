#!/usr/bin/env python3
# Mutant row lookup

import argparse
import sys


def collapse(text):
    """Return text without leading and trailing blanks and with inner runs of blanks as one."""
    return " ".join(text.split())


def find_line(lines, old, hint):
    """Return the index of the line that matches old with blanks collapsed, or None.

    Of several matching lines, one with the exact spacing of old is taken first,
    so that a row keeps its line while the file keeps that spacing, and then the
    line nearest the hint.
    """
    want = collapse(old)
    matches = [index for index, text in enumerate(lines) if collapse(text) == want]
    if not matches:
        return None
    exact = old.strip()
    return min(matches, key=lambda index: (lines[index].strip() != exact, abs(index + 1 - hint), index))


def main():
    parser = argparse.ArgumentParser(description="Find a mutant row's old text and apply its new text")
    parser.add_argument("path", help="RTL file to search")
    parser.add_argument("hint", type=int, help="line number of the row, used only as a hint")
    parser.add_argument("old", help="old text of the line; blanks are compared collapsed")
    parser.add_argument("new", nargs="?", help="new text; without it only print the line found")
    args = parser.parse_args()

    # Exit 3 when the file or its old text is gone
    try:
        with open(args.path) as handle:
            lines = handle.read().split("\n")
    except FileNotFoundError:
        return 3
    index = find_line(lines, args.old, args.hint)
    if index is None:
        return 3
    if args.new is None:
        print(index + 1)
        return 0

    # Keep the indentation of the line found
    text = lines[index]
    indent = text[: len(text) - len(text.lstrip())]
    lines[index] = indent + args.new.strip()
    with open(args.path, "w") as handle:
        handle.write("\n".join(lines))
    print(index + 1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
