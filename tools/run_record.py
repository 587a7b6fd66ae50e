#!/usr/bin/env python3
"""Pass only a gatesyn run record that ended in pass with exit code 0."""

import json
import sys


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: run_record.py RECORD EXIT_CODE LABEL")
    path, seen_code, label = sys.argv[1:]
    try:
        with open(path) as record_file:
            record = json.load(record_file)
        end = record["end"]
        code = record["exit_code"]
    except (OSError, ValueError, KeyError, TypeError) as error:
        print(f"FAIL  {label}: no readable run record in {path} ({error})")
        return 1

    # Report the reasons of any other end
    for reason in record.get("reasons", []):
        place = reason.get("place") or {}
        where = f"{place.get('file', '')}:{place.get('line', '')}" if place else ""
        print(f"      {reason.get('code', '')} {where} {reason.get('detail', '')}")
    if end != "pass" or code != 0 or str(code) != seen_code:
        print(f"FAIL  {label}: {end}, exit code {code} (seen {seen_code})")
        return 1
    print(f"PASS  {label}: {record.get('claim', '')}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
