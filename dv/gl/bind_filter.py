#!/usr/bin/env python3
"""Copy of a source file without some of its binds, for a gate-level build."""

import argparse
import re
import sys

BIND = re.compile(r"\bbind\s+(\w+)(?:\s*:\s*[\w\s,.\[\]]+?)?\s+(\w+)")


def bind_spans(text):
    """Start, end, target module and checker of every bind statement in the text."""
    spans = []
    position = 0
    length = len(text)
    while position < length:
        if text.startswith("//", position):
            end = text.find("\n", position)
            position = length if end < 0 else end
            continue
        if text.startswith("/*", position):
            end = text.find("*/", position + 2)
            position = length if end < 0 else end + 2
            continue
        if text[position] == '"':
            end = position + 1
            while end < length and text[end] != '"':
                end += 2 if text[end] == "\\" else 1
            position = end + 1
            continue
        match = BIND.match(text, position)
        if match and (position == 0 or not (text[position - 1].isalnum() or text[position - 1] in "_$`")):
            # The statement ends at the first semicolon outside brackets
            depth = 0
            end = match.end()
            while end < length:
                if text.startswith("//", end):
                    newline = text.find("\n", end)
                    end = length if newline < 0 else newline
                    continue
                if text.startswith("/*", end):
                    close = text.find("*/", end + 2)
                    end = length if close < 0 else close + 2
                    continue
                character = text[end]
                if character in "([{":
                    depth += 1
                elif character in ")]}":
                    depth -= 1
                elif character == ";" and depth == 0:
                    break
                end += 1
            if end >= length:
                sys.exit(f"unterminated bind of {match.group(1)}")
            spans.append((position, end + 1, match.group(1), match.group(2)))
            position = end + 1
            continue
        position += 1
    return spans


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--module", required=True, help="module whose binds are dropped")
    parser.add_argument("--checker", action="append", default=[], help="checker whose binds are dropped")
    parser.add_argument("--source", required=True)
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    with open(args.source) as handle:
        text = handle.read()
    dropped = 0
    for start, end, target, checker in reversed(bind_spans(text)):
        if target == args.module or checker in args.checker:
            text = text[:start] + f"// bind {target} {checker} left out in the gate-level build" + text[end:]
            print(f"{args.source}: bind {target} {checker} left out")
            dropped += 1
    with open(args.output, "w") as handle:
        handle.write(text)
    print(f"{args.source}: {dropped} binds left out")


if __name__ == "__main__":
    main()
