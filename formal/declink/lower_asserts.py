#!/usr/bin/env python3
"""Rewrite the concurrent assertions of RTL files as boolean ones."""

import re
import sys

START = re.compile(r"\bassert\s+property\s*\(")
CLOCK = re.compile(r"^\s*@\s*\(\s*posedge\s+(\w+)\s*\)\s*")
DISABLE = re.compile(r"^disable\s+iff\s*\(")


def closing(text, open_at):
    """Index of the parenthesis that closes the one at open_at."""
    depth = 0
    for index in range(open_at, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    raise ValueError("unbalanced parentheses")


def split_top(text, operator):
    """Split text at operator where it stands outside every parenthesis."""
    depth = 0
    for index in range(len(text)):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and text.startswith(operator, index):
            return text[:index], text[index + len(operator):]
    return None


def unstable(text):
    """Write $stable(x) as a comparison with $past(x)."""
    while "$stable(" in text:
        open_at = text.index("$stable(") + len("$stable")
        close_at = closing(text, open_at)
        value = text[open_at + 1:close_at].strip()
        start = open_at - len("$stable")
        text = text[:start] + "((" + value + ") == $past(" + value + "))" + text[close_at + 1:]
    return text


def lower(body):
    clock = CLOCK.match(body)
    if not clock:
        raise ValueError("no clock: " + body)
    rest = body[clock.end():].strip()

    disable = None
    if DISABLE.match(rest):
        open_at = rest.index("(")
        close_at = closing(rest, open_at)
        disable = rest[open_at + 1:close_at].strip()
        rest = rest[close_at + 1:].strip()

    rest = unstable(rest)
    if split_top(rest, "|->") is None and split_top(rest, "|=>") is None:
        expr = "(" + rest + ")"
        if disable:
            expr = "(" + disable + ") || " + expr
        return "@(posedge " + clock.group(1) + ") " + expr

    parts = split_top(rest, "|->")
    if parts is not None:
        cause, effect = (part.strip() for part in parts)
        terms = ["!(" + cause + ")", "(" + effect + ")"]
        if disable:
            terms.insert(0, "(" + disable + ")")
    else:
        cause, effect = (part.strip() for part in split_top(rest, "|=>"))
        # The attempt starts one cycle earlier, so both cycles must be enabled.
        held = "(" + cause + ")"
        if disable:
            held = "!(" + disable + ") && " + held
        terms = ["!$past(" + held + ")", "(" + effect + ")"]
        if disable:
            terms.insert(0, "(" + disable + ")")
    return "@(posedge " + clock.group(1) + ") " + " || ".join(terms)


def convert(text):
    out = []
    position = 0
    count = 0
    for found in START.finditer(text):
        if found.start() < position:
            continue
        open_at = found.end() - 1
        close_at = closing(text, open_at)
        body = " ".join(text[open_at + 1:close_at].split())
        out.append(text[position:found.start()])
        out.append("assert property (" + lower(body) + ")")
        position = close_at + 1
        count += 1
    out.append(text[position:])
    return "".join(out), count


def main(argv):
    # The front end of the proofs takes no implication and no $stable, so each
    # "assert property" with |-> or |=> and an optional "disable iff" becomes a
    # boolean property with $past. Every other line is copied as it is.
    if len(argv) < 2 or len(argv) % 2:
        sys.stderr.write("usage: lower_asserts.py IN OUT [IN OUT ...]\n")
        return 2
    for source, target in zip(argv[0::2], argv[1::2]):
        with open(source) as handle:
            text = handle.read()
        lowered, count = convert(text)
        if "|->" in lowered or "|=>" in lowered:
            sys.stderr.write(source + ": an implication was left\n")
            return 1
        with open(target, "w") as handle:
            handle.write(lowered)
        print(source + ": " + str(count) + " assertions")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
