#!/usr/bin/env python3
# =============================================================================
# sf_dedup.py : merge identical per-instance modules of an RTLIL file
# =============================================================================

import collections
import hashlib
import re
import sys

INTERNAL = re.compile(r"\$[A-Za-z_]+\$[0-9]+")
NAME_ATTRIBUTE = re.compile(r"(?m)^\s*attribute \\(src|hdlname) [^\n]*\n")
CELL = re.compile(r"(?m)^(\s*cell )(\S+)( )")


def read_modules(path):
    head = []
    modules = collections.OrderedDict()
    pending = []
    current = None
    with open(path) as handle:
        for line in handle:
            if current is None:
                if line.startswith("attribute "):
                    pending.append(line)
                elif line.startswith("module "):
                    current = line.split()[1]
                    modules[current] = pending + [line]
                    pending = []
                else:
                    head.extend(pending)
                    head.append(line)
                    pending = []
            else:
                modules[current].append(line)
                if line.rstrip() == "end":
                    current = None
    head.extend(pending)
    return head, collections.OrderedDict((name, "".join(body)) for name, body in modules.items())


# Two bodies are the same module when they differ only in the module name,
# the source and hierarchy attributes and the numbering of internal names.
def body_key(name, body):
    body = body.replace(f"module {name}\n", "module top\n", 1)
    body = NAME_ATTRIBUTE.sub("", body)
    numbers = {}
    body = INTERNAL.sub(lambda match: numbers.setdefault(match.group(0), f"$n{len(numbers)}"), body)
    return hashlib.sha1(body.encode()).hexdigest()


def main():
    source, target, keep = sys.argv[1], sys.argv[2], set(sys.argv[3:])
    head, modules = read_modules(source)
    before = len(modules)

    # Parents become equal once their children are merged, so merge until
    # nothing changes.
    while True:
        first = {}
        merged = {}
        for name, body in modules.items():
            digest = body_key(name, body)
            if digest in first and name not in keep:
                merged[name] = first[digest]
            else:
                first.setdefault(digest, name)
        if not merged:
            break
        for name in merged:
            del modules[name]
        for name in modules:
            modules[name] = CELL.sub(
                lambda match: match.group(1) + merged.get(match.group(2), match.group(2)) + match.group(3),
                modules[name])

    with open(target, "w") as handle:
        handle.write("".join(head))
        handle.write("".join(modules.values()))
    print(f"sf_dedup: {before} modules, {len(modules)} after merging identical bodies")
    return 0


if __name__ == "__main__":
    sys.exit(main())
