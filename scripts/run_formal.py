#!/usr/bin/env python3

import argparse
import concurrent.futures
import re
import subprocess
import sys
from pathlib import Path

ENGINE = "smtbmc bitwuzla"
RESULT = re.compile(r"DONE \((\w+), rc=(\d+)\)")


def expand(root, words):
    sources = []
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            listing = root / words[index + 1]
            lines = [re.sub(r"//.*", "", line).strip() for line in listing.read_text().splitlines()]
            sources += expand(root, " ".join(lines).split())
            index += 2
            continue
        if word.startswith("-G") or word.startswith("-D"):
            sources.append(word)
        elif word.startswith("-"):
            raise ValueError(f"cannot read option {word}")
        else:
            path = root / word
            if not path.exists():
                raise ValueError(f"{word} does not exist")
            sources.append(str(path))
        index += 1
    return sources


def prove(root, build, timeout, entry):
    words = entry.split()
    if len(words) < 5:
        return entry, "FAIL", "expected: name top mode depth sources"
    name, top, mode, depth = words[:4]
    folder = build / name
    folder.mkdir(parents=True, exist_ok=True)
    if mode not in ("prove", "bmc") or not depth.isdigit():
        return name, "FAIL", f"mode must be prove or bmc and depth a number: '{entry}'"
    try:
        sources = expand(root, words[4:])
    except (ValueError, OSError) as error:
        return name, "FAIL", str(error)
    template = (root / "dv" / "formal" / "template.sby").read_text()
    script = folder / f"{name}.sby"
    script.write_text(template.format(mode=mode, depth=depth, timeout=timeout, engine=ENGINE,
                                      sources=" ".join(sources), top=top))
    log = folder / "sby.log"
    with open(log, "w") as handle:
        result = subprocess.run(["sby", "-f", "-d", str(folder / "work"), str(script)],
                                stdout=handle, stderr=subprocess.STDOUT, text=True)
    match = RESULT.search(log.read_text())
    status = match.group(1) if match else "NO RESULT"
    if result.returncode == 0 and status == "PASS":
        kind = "proved by induction" if mode == "prove" else "bounded"
        return name, "PASS", f"{kind}, depth {depth}"
    return name, "FAIL", f"{status} (sby exit {result.returncode}), see {log}"


def main():
    parser = argparse.ArgumentParser(description="Run the SymbiYosys proofs.")
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("-j", "--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds a proof")
    args = parser.parse_args()

    root = Path(__file__).resolve().parent.parent
    listing = root / "dv" / "formal" / "proofs.txt"
    entries = []
    if listing.exists():
        for raw in listing.read_text().splitlines():
            line = raw.split("#", 1)[0].strip()
            if line:
                entries.append(line)
    if not entries:
        print("dv/formal/proofs.txt lists no proof")
        print("0 proved, 1 failed")
        return 1

    build = Path(args.build).resolve()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(prove, root, build, args.timeout, entry) for entry in entries]
        for future in concurrent.futures.as_completed(futures):
            name, status, detail = future.result()
            print(f"{status}  {name}: {detail}", flush=True)
            results.append(status)
    proved = results.count("PASS")
    print(f"{proved} proved, {len(results) - proved} failed")
    return 0 if proved == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
