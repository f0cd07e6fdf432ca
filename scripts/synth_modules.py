#!/usr/bin/env python3
"""Merges identical modules of an elaborated RTLIL design, one per distinct body,
and writes each with its children as black boxes."""

import hashlib
import os
import re
import sys
from collections import Counter

source, folder, table = sys.argv[1:4]

# Module blocks with their attribute lines
blocks = {}
order = []
pending = []
current = None
with open(source) as handle:
    for line in handle:
        if current is None:
            if line.startswith("module "):
                name = line.split()[1]
                current = [name, pending + [line]]
                pending = []
            elif line.startswith("attribute "):
                pending.append(line)
            continue
        current[1].append(line)
        if line == "end\n":
            blocks[current[0]] = current[1]
            order.append(current[0])
            current = None

cell_line = re.compile(r"^(\s*cell )(\S+)( .*)$")
children = {name: Counter() for name in blocks}
for name, lines in blocks.items():
    for line in lines:
        match = cell_line.match(line)
        if match and match.group(2) in blocks:
            children[name][match.group(2)] += 1

# Slang names each module after its first instance and numbers its internal
# wires and cells in one design-wide sequence, in an order that differs
# between copies. A body is therefore compared as the sorted list of its
# items, with internal names blanked and every child replaced by its class.
klass = {}
canon = {}
private = re.compile(r"(?<=\s)\$\S+")


def class_of(name):
    if name in klass:
        return klass[name]
    for child in children[name]:
        class_of(child)
    items = []
    attached = False
    for line in blocks[name][:-1]:
        if line.startswith("module "):
            continue
        match = cell_line.match(line)
        if match:
            kind = match.group(2)
            kind = f"<{klass[kind]}>" if kind in blocks else kind
            line = f"{match.group(1)}{kind}{private.sub('$', match.group(3))}\n"
        else:
            line = private.sub("$", line)
        if not items or (line.startswith("  ") and not line.startswith("   ") and not attached):
            items.append(line)
        else:
            items[-1] += line
        attached = line.startswith("  attribute ")
    key = "".join(sorted(items))
    klass[name] = canon.setdefault(key, len(canon))
    return klass[name]


top = next(name for name in order if not any(name in c for c in children.values()))
class_of(top)

# Instances in the whole design, from the top down
count = Counter({top: 1})
stack = [top]
while stack:
    name = stack.pop()
    for child, number in children[name].items():
        count[child] += count[name] * number
        stack.append(child)

# One module per class, named after its definition, numbered when the
# definition has several
first = {}
for name in order:
    if name in klass:
        first.setdefault(klass[name], name)
definitions = Counter(first[index].lstrip("\\").split("$")[0] for index in first)
numbered = Counter()
clean = {}
for index, name in first.items():
    definition = name.lstrip("\\").split("$")[0]
    if definitions[definition] > 1:
        numbered[definition] += 1
        definition = f"{definition}_{numbered[definition]}"
    clean[index] = definition

# Children before parents
post = []
for index, name in first.items():
    def visit(index):
        if index in post:
            return
        for child in children[first[index]]:
            visit(klass[child])
        post.append(index)
    visit(index)


def renamed(line):
    if line.startswith("module "):
        return f"module \\{clean[klass[line.split()[1]]]}\n"
    match = cell_line.match(line)
    if match and match.group(2) in blocks:
        return f"{match.group(1)}\\{clean[klass[match.group(2)]]}{match.group(3)}\n"
    return line


def stub(name):
    """A child's ports alone, as a black box."""
    header = next(line for line in blocks[name] if line.startswith("module "))
    ports = [line for line in blocks[name] if re.match(r"^  wire .*\b(input|output|inout) ", line)]
    return "attribute \\blackbox 1\n" + renamed(header) + "".join(ports) + "end\n"


# One file a module, and a table of module, instances in the whole design,
# children with their counts, first instance, size of the body and its digest
os.makedirs(folder, exist_ok=True)
with open(table, "w") as rows:
    for index in post:
        name = first[index]
        text = "".join(renamed(line) for line in blocks[name])
        kids = Counter()
        stubs = {}
        for child, number in children[name].items():
            kids[clean[klass[child]]] += number
            stubs.setdefault(clean[klass[child]], stub(child))
        text += "".join(stubs[child] for child in sorted(stubs))
        with open(os.path.join(folder, clean[index] + ".il"), "w") as out:
            out.write(text)
        instances = sum(count[n] for n in klass if klass[n] == index)
        listed = ",".join(f"{child}:{number}" for child, number in sorted(kids.items())) or "-"
        path = name.split("$", 1)[1] if "$" in name else name.lstrip("\\")
        digest = hashlib.sha1(text.encode()).hexdigest()[:16]
        rows.write(f"{clean[index]}\t{instances}\t{listed}\t{path}\t{len(blocks[name])}\t{digest}\n")
