# Applies one row of a fault table to a copy of the tree: apply.py TABLE ID COPY
# Exits 1 when the line no longer holds the old text, 2 when there is no such row.
import sys

table, ident, copy = sys.argv[1:4]
row = None
for line in open(table):
    fields = line.rstrip("\n").split("\t")
    if fields[0] == ident:
        row = fields
        break
if row is None:
    sys.exit(2)

path, number, old, new = row[1], int(row[2]), row[4], row[5]
lines = open(copy + "/" + path).read().split("\n")
if lines[number - 1].strip() != old:
    sys.exit(1)
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(copy + "/" + path, "w").write("\n".join(lines))
