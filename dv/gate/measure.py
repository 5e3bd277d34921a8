#!/usr/bin/env python3
import argparse
import os
import resource
import subprocess
import sys
import time

PAGE = os.sysconf("SC_PAGE_SIZE")


def tree_rss(root):
    children, rss = {}, {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(entry))
        rss[int(entry)] = int(fields[21]) * PAGE
    total, stack = 0, [root]
    while stack:
        pid = stack.pop()
        total += rss.get(pid, 0)
        stack += children.get(pid, [])
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="file for the summary line")
    parser.add_argument("--log", required=True, help="file for the command's output")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    if not args.command:
        sys.exit("measure: no command")

    # SAMPLING
    # The resident memory of the whole process tree is summed once a second,
    # since the compiler jobs run beside the Verilator process, which stays
    # resident until they end.
    start = time.monotonic()
    with open(args.log, "w") as log:
        process = subprocess.Popen(args.command, stdout=log, stderr=subprocess.STDOUT)
        peak = 0
        while process.poll() is None:
            peak = max(peak, tree_rss(process.pid))
            time.sleep(1)
    wall = time.monotonic() - start
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)

    summary = (f"wall {wall / 60:.1f} min, CPU {(usage.ru_utime + usage.ru_stime) / 60:.1f} min, "
               f"peak {peak / 2**30:.2f} GB in all processes, "
               f"{usage.ru_maxrss / 2**20:.2f} GB in the largest")
    with open(args.out, "w") as out:
        out.write(summary + "\n")
    print(summary)
    sys.exit(process.returncode)


if __name__ == "__main__":
    main()
