#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

ENGINE = "smtbmc bitwuzla"
COVER_ENGINE = "smtbmc bitwuzla"
RESULT = re.compile(r"DONE \((\w+), rc=(\d+)\)")
COVER = re.compile(r"^\s*(?:\w+\s*:\s*)?cover\s*\(", re.MULTILINE)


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


def split_options(words):
    """Take budget=S, engine=WORDS, cover=WORDS, reach=N and cover_param=P=V off the front."""
    engines = {"engine": ENGINE, "cover": COVER_ENGINE}
    numbers = {"reach": None, "budget": None}
    cover_params = []
    while words and "=" in words[0] and words[0].partition("=")[0] in \
            ("engine", "cover", "reach", "budget", "cover_param"):
        key, _, first = words[0].partition("=")
        if key == "cover_param":
            if not re.fullmatch(r"[A-Za-z_]\w*=\S+", first):
                raise ValueError(f"cover_param= takes NAME=VALUE, not '{first}'")
            cover_params.append(f"-G{first}")
            words = words[1:]
            continue
        if key in numbers:
            if not first.isdigit():
                raise ValueError(f"{key}= takes a number, not '{first}'")
            numbers[key] = int(first)
            words = words[1:]
            continue
        engine = [first]
        index = 1
        while index < len(words) and "=" not in words[index] and not words[index].startswith("-") \
                and "/" not in words[index]:
            engine.append(words[index])
            index += 1
        engine = [word for word in engine if word]
        if not engine:
            raise ValueError(f"{key}= names no engine")
        engines[key] = " ".join(engine)
        words = words[index:]
    if numbers["budget"] is None:
        raise ValueError("the line gives no budget= in seconds")
    return (engines["engine"], engines["cover"], numbers["reach"], numbers["budget"],
            cover_params, words)


def run_sby(root, folder, name, mode, depth, timeout, engine, sources, top):
    folder.mkdir(parents=True, exist_ok=True)
    template = (root / "dv" / "formal" / "template.sby").read_text()
    script = folder / f"{name}.sby"
    script.write_text(template.format(mode=mode, depth=depth, timeout=timeout, engine=engine,
                                      sources=" ".join(sources), top=top))
    log = folder / "sby.log"
    code = None
    with open(log, "w") as handle:
        # sby stops the engines at its own timeout; the wait here only catches a hang after it
        process = subprocess.Popen(["sby", "-f", "-d", str(folder / "work"), str(script)],
                                   stdout=handle, stderr=subprocess.STDOUT, text=True,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout + 120)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
    text = log.read_text()
    match = RESULT.search(text)
    status = match.group(1) if match else "NO RESULT"
    if code is None:
        status = "TIMEOUT"
    return code == 0 and status == "PASS", status, code, text, log


def prove(root, build, scale, entry):
    words = entry.split()
    if len(words) < 5:
        return words[0] if words else entry, "BAD LINE", "expected: name top mode depth sources"
    name, top, mode, depth = words[:4]
    folder = build / name
    if mode not in ("prove", "bmc") or not depth.isdigit():
        return name, "BAD LINE", f"mode must be prove or bmc and depth a number: '{entry}'"
    try:
        engine, cover_engine, reach, budget, cover_params, source_words = \
            split_options(words[4:])
        if not source_words:
            raise ValueError("no sources after the engine")
        sources = expand(root, source_words)
    except (ValueError, OSError, IndexError) as error:
        return name, "BAD LINE", str(error)

    # The budget covers the proof and its cover run together
    budget = max(1, round(budget * scale))
    start = time.monotonic()
    passed, status, code, _, log = run_sby(root, folder / mode, name, mode, depth, budget,
                                           engine, sources, top)
    proof_time = time.monotonic() - start
    if not passed:
        return name, "FAIL", (f"{status} (sby exit {code}, {engine}, {proof_time:.0f}s of a "
                              f"{budget}s budget), see {log}")
    kind = "proved by induction" if mode == "prove" else "bounded"
    detail = f"{kind}, depth {depth}, {engine}, {proof_time:.0f}s"

    # Every cover of the harness must be reached within the proof's depth or reach=
    covers = sum(len(COVER.findall(Path(source).read_text())) for source in sources
                 if source.endswith(".sv") and "/dv/formal/" in source)
    if not covers:
        return name, "PASS", f"{detail}, no covers"
    left = budget - int(proof_time)
    if left <= 0:
        return name, "FAIL", f"{detail}, but no budget is left for the cover run"
    start = time.monotonic()
    reach = reach or depth
    passed, status, code, text, log = run_sby(root, folder / "cover", name, "cover", reach,
                                              left, cover_engine, sources + cover_params, top)
    cover_time = time.monotonic() - start
    if not passed:
        return name, "FAIL", (f"{detail}, but covers {status} (sby exit {code}, {cover_engine}, "
                              f"{cover_time:.0f}s of {left}s left), see {log}")

    # sby passes a cover run only when every cover is reached, each with a trace of its own
    traces = len(re.findall(r"summary: cover trace: ", text))
    lengths = [int(length) for length in re.findall(r"Converted (\d+) time steps", text)]
    lengths += [int(step) + 1 for step in re.findall(r"Reached cover statement in step (\d+)", text)]
    if not traces or not lengths:
        return name, "FAIL", f"{detail}, but the cover log shows no trace, see {log}"
    return name, "PASS", (f"{detail}; {traces} covers reached, the longest trace {max(lengths)} "
                          f"steps, {cover_engine}, {cover_time:.0f}s")


def read_known(path):
    known = {}
    if path.exists():
        for raw in path.read_text().splitlines():
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser(description="Run the SymbiYosys proofs.")
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--budget-scale", type=float, default=1.0,
                        help="factor on every proof's budget= for a slower machine")
    parser.add_argument("--known", default="dv/formal/known_failures.txt")
    parser.add_argument("--filter", default="", help="regular expression on the proof name")
    args = parser.parse_args()

    root = Path(__file__).resolve().parent.parent
    listing = root / "dv" / "formal" / "proofs.txt"
    entries = []
    if listing.exists():
        for raw in listing.read_text().splitlines():
            line = raw.split("#", 1)[0].strip()
            if line and re.search(args.filter, line.split()[0]):
                entries.append(line)
    if not entries:
        print("dv/formal/proofs.txt lists no proof")
        print("0 passed, 1 failed")
        return 1
    known = read_known(root / args.known)
    names = [entry.split()[0] for entry in entries]
    stale = sorted(name for name in known if name not in names and not args.filter)

    build = Path(args.build).resolve()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(prove, root, build, args.budget_scale, entry)
                   for entry in entries]
        for future in concurrent.futures.as_completed(futures):
            try:
                name, status, detail = future.result()
            except Exception as error:  # a crash of the runner counts against the proof
                name, status, detail = "?", "FAIL", f"runner error: {error}"
            # A line that cannot be read is never covered by the known failures
            listed = name in known and status != "BAD LINE"
            if status == "PASS" and listed:
                status = "PASS (listed as a known failure: remove it)"
            elif status != "PASS" and listed:
                status = "KNOWN FAIL"
            print(f"{status}  {name}: {detail}", flush=True)
            results.append((name, status))

    passed = sum(1 for _, status in results if status.startswith("PASS"))
    known_failed = sorted(name for name, status in results if status == "KNOWN FAIL")
    failed = len(results) - passed - len(known_failed)
    for name in stale:
        print(f"note: {args.known} lists {name}, which proofs.txt does not have")
    if known_failed:
        print(f"{len(known_failed)} known failures: {' '.join(known_failed)}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
