#!/usr/bin/env python3
# =============================================================================
# timed.py: runs one make target and prints its times
# =============================================================================
"""Run a command and print one line with its wall and CPU time.

The CPU time is the user and system time of the command and of every
process below it that its parent waited for, as wait4() reports it. A
process left running in the background and never waited for is not in it.
The exit code of the command is passed on.
"""

import os
import subprocess
import sys
import time


def minutes(seconds):
    return f"{int(seconds // 60)}:{int(seconds % 60):02d}"


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: timed.py NAME COMMAND [WORD ...]")
    name, command = sys.argv[1], sys.argv[2:]
    start = time.monotonic()
    process = subprocess.Popen(command)
    _, status, usage = os.wait4(process.pid, 0)
    wall = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime
    code = os.waitstatus_to_exitcode(status)
    print(f"TIME {name:15} wall {minutes(wall):>7}  cpu {minutes(cpu):>8}"
          f"  ({wall:.0f} s, {cpu:.0f} s)  exit {code}", flush=True)
    sys.exit(code if code >= 0 else 128 - code)


if __name__ == "__main__":
    main()
