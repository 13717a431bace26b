#!/usr/bin/env python3
# Register header check runner

import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "apb" / "regs_header"


def main():
    compiler = shutil.which("gcc")
    if compiler is None:
        print("gcc not found")
        print("0 passed, 1 failed")
        return 1
    BUILD.mkdir(parents=True, exist_ok=True)
    binary = BUILD / "check_header"
    command = [compiler, "-O2", "-Wall", "-Wextra", "-Werror", "-std=c99",
               f"-I{ROOT / 'sw' / 'include'}", str(HERE / "check_header.c"), "-o", str(binary)]
    print("compiling: " + " ".join(command[:6]) + " check_header.c", flush=True)
    build = subprocess.run(command, text=True, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    print(build.stdout, end="", flush=True)
    if build.returncode != 0:
        print("0 passed, 1 failed")
        return 1
    print("running the header check", flush=True)
    run = subprocess.run([str(binary)], text=True, stdout=subprocess.PIPE,
                         stderr=subprocess.STDOUT)
    print(run.stdout, end="", flush=True)
    lines = run.stdout.splitlines()
    if not lines or " passed, " not in lines[-1]:
        print(f"header check ended without a summary, exit code {run.returncode}")
        print("0 passed, 1 failed")
        return 1
    return 1 if run.returncode else 0


if __name__ == "__main__":
    sys.exit(main())
