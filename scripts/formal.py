#!/usr/bin/env python3
# ============================================================================
# formal.py : Runs every SymbiYosys proof of dv/formal in parallel
# ============================================================================

import argparse
import os
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
PROOFS = ROOT / "dv" / "formal"

# Wall-clock limit of one proof in seconds, with a margin over the longest
# measured run on a loaded machine
DEFAULT_LIMIT = 900


def run_proof(sby, build, limit):
    """Run one .sby file and return (name, status, seconds)."""
    name = sby.stem
    workdir = build / name
    start = time.monotonic()
    env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp"))
    command = ["sby", "-f", "-d", str(workdir), sby.name]
    # Each proof runs in its own process group, so a time-out also ends the
    # solvers that sby has started
    process = subprocess.Popen(
        command,
        cwd=PROOFS,
        env=env,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        start_new_session=True,
    )
    try:
        output, _ = process.communicate(timeout=limit)
        status_file = workdir / "status"
        status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
        # Only a clean PASS counts, whatever the return code says
        if process.returncode != 0 and status == "PASS":
            status = "ERROR"
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        try:
            output, _ = process.communicate(timeout=30)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
        status = "TIMEOUT"
    seconds = time.monotonic() - start
    build.mkdir(parents=True, exist_ok=True)
    (build / f"{name}.log").write_text(output)
    return name, status, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--limit", type=int, default=DEFAULT_LIMIT, help="seconds per proof")
    parser.add_argument("--build", default=os.environ.get("BUILD_DIR", "build"))
    parser.add_argument("names", nargs="*", help="proofs to run, all by default")
    args = parser.parse_args()

    build = (ROOT / args.build / "formal").resolve()
    proofs = sorted(PROOFS.glob("*.sby"))
    if args.names:
        proofs = [proof for proof in proofs if proof.stem in args.names]
        missing = set(args.names) - {proof.stem for proof in proofs}
        if missing:
            print(f"formal: no proof named {', '.join(sorted(missing))}", file=sys.stderr)
            return 1
    if not proofs:
        print("formal: no proof found", file=sys.stderr)
        return 1

    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda sby: run_proof(sby, build, args.limit), proofs))
    total = time.monotonic() - start

    failed = 0
    for name, status, seconds in results:
        print(f"formal: {name:<20} {status:<8} {seconds:7.1f} s")
        failed += status != "PASS"
    print(f"formal: {len(results) - failed} passed, {failed} failed, {total:.0f} s in all")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
