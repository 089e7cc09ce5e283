#!/usr/bin/env python3
import re
import sys

HEADER = re.compile(r"^generated-by: gatesyn \S+")
WARNING = re.compile(r"^Warning: \[([A-Z]+-\d+)\] ([^:\s]+):(\d+): (.+)$")
NOTE = re.compile(r"^Note: \[([A-Z]+-\d+)\] (.+)$")


def read_waivers(path):
    waivers = []
    for number, line in enumerate(open(path), 1):
        line = line.rstrip("\n")
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 4 or not all(field.strip() for field in fields):
            sys.exit(f"{path}:{number}: expected code, file, message text and reason")
        waivers.append({"code": fields[0], "file": fields[1], "text": fields[2], "used": False})
    return waivers


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: elab_check.py WAIVERS LOG")
    waivers = read_waivers(sys.argv[1])
    failed = False
    seen_header = False
    for line in open(sys.argv[2]):
        line = line.rstrip("\n")
        if not line.strip():
            continue
        if HEADER.match(line):
            seen_header = True
            continue
        if NOTE.match(line):
            continue
        warning = WARNING.match(line)
        if warning:
            code, path, _, text = warning.groups()
            match = [w for w in waivers if w["code"] == code and w["file"] == path and w["text"] in text]
            if match:
                match[0]["used"] = True
                print(f"waived: {line}")
            else:
                print(f"not waived: {line}")
                failed = True
            continue
        print(f"not understood: {line}")
        failed = True
    if not seen_header:
        print("no output of the elaboration check")
        failed = True
    for waiver in waivers:
        if not waiver["used"]:
            print(f"waiver not used: {waiver['code']} {waiver['file']} {waiver['text']}")
            failed = True
    sys.exit(1 if failed else 0)


main()
