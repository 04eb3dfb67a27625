#!/usr/bin/env python3
# ============================================================================
# runtime_cache.py : Verilator run-time objects shared by the builds
# ============================================================================
"""Compiler wrapper that Verilator's make places before every compile.

A source of Verilator's own run-time library is compiled once per command
line and the object is copied into every later build that compiles it with
the same command. Every other compile runs as it is. The coverage run
empties its cache folder at its start, and the folder of the unit tests'
builds is named by the Verilator version (Makefile), so an object never
outlives the Verilator installation that it was compiled from.
"""

import fcntl
import hashlib
import os
import shutil
import subprocess
import sys

CACHE_VARIABLE = "VFW_RUNTIME_CACHE"
ROOT_VARIABLE = "VFW_VERILATOR_INCLUDE"


def cached_compile(command, cache, include):
    # Only "-c -o OBJECT SOURCE" of a run-time source is taken
    if "-c" not in command or "-o" not in command:
        return None
    source = command[-1]
    output_index = command.index("-o") + 1
    if output_index >= len(command) - 1:
        return None
    if not os.path.isabs(source) or os.path.dirname(source) != include:
        return None
    output = command[output_index]
    depend = os.path.splitext(output)[0] + ".d"

    # Key of everything but the object's own name
    key_words = command[:output_index] + command[output_index + 1:]
    key = hashlib.sha256("\0".join(key_words).encode()).hexdigest()[:24]
    stem = os.path.join(cache, f"{os.path.basename(source)}.{key}")

    os.makedirs(cache, exist_ok=True)
    with open(stem + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not os.path.isfile(stem + ".o"):
            code = subprocess.call(command)
            if code != 0:
                return code
            # Copied in under a temporary name, so a half copied object is
            # never taken for a whole one
            for suffix, made in ((".d", depend), (".o", output)):
                if os.path.isfile(made):
                    shutil.copyfile(made, stem + suffix + ".part")
                    os.replace(stem + suffix + ".part", stem + suffix)
            return 0
    shutil.copyfile(stem + ".o", output)
    if os.path.isfile(stem + ".d"):
        shutil.copyfile(stem + ".d", depend)
    return 0


def main():
    command = sys.argv[1:]
    if not command:
        print("runtime_cache.py: no command", file=sys.stderr)
        return 2
    cache = os.environ.get(CACHE_VARIABLE)
    include = os.environ.get(ROOT_VARIABLE)
    if cache and include:
        code = cached_compile(command, cache, os.path.normpath(include))
        if code is not None:
            return code
    os.execvp(command[0], command)


if __name__ == "__main__":
    sys.exit(main())
