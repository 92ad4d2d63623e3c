import hashlib
import json
import sys

# Sources whose contents differ from what the run record of a synthesis run
# saw, so a failed proof can be told apart from a layout of older RTL.
record_path = sys.argv[1]
with open(record_path) as record_file:
    record = json.load(record_file)

for entry in record["inputs"]:
    if entry["role"] not in ("rtl", "other"):
        continue
    try:
        with open(entry["path"], "rb") as source:
            digest = hashlib.sha256(source.read()).hexdigest()
    except OSError:
        print(f"{entry['path']} (missing)")
        continue
    if digest != entry["sha256"]:
        print(entry["path"])
