#!/usr/bin/env python3
import json
import subprocess
import sys


def number(text):
    if text in ("True", "False"):
        return int(text == "True")
    try:
        return int(text, 0)
    except ValueError:
        return text.lower()


def main():
    pcap = sys.argv[1]
    with open(pcap + ".json") as handle:
        beliefs = [json.loads(line) for line in handle if line.strip()]
    with open(pcap + ".prefs") as handle:
        prefs = [line.strip() for line in handle if line.strip()]
    fields = sorted({key for belief in beliefs for key in belief})
    if not beliefs:
        print(f"{pcap}: no frames")
        return 0

    command = ["tshark", "-r", pcap, "-T", "fields", "-E", "separator=/t", "-E", "occurrence=a",
               "-E", "aggregator=,"]
    for pref in prefs:
        command += ["-o", pref]
    for field in fields:
        command += ["-e", field]
    decoded = subprocess.run(command, capture_output=True, text=True, check=True).stdout.splitlines()

    errors = 0
    if len(decoded) != len(beliefs):
        print(f"{pcap}: {len(decoded)} frames decoded, {len(beliefs)} generated")
        errors += 1
    for index, (line, belief) in enumerate(zip(decoded, beliefs), start=1):
        columns = dict(zip(fields, line.split("\t")))
        for field, meant in belief.items():
            text = columns.get(field, "")
            seen = [number(value) for value in text.split(",")] if text else []
            if not isinstance(meant, list):
                meant = [number(meant)]
            if seen != meant:
                errors += 1
                if errors <= 20:
                    print(f"{pcap}: frame {index} {field}: decoded {seen}, generated {meant}")
    print(f"{pcap}: {len(beliefs)} frames, {errors} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
