#!/usr/bin/env python3
# =============================================================================
# cc_cache.py
# Reuses Poppy's DPI library build across tests
# =============================================================================
"""Poppy compiles the DPI C sources of a file list into a shared library at
the start of every run, with one cc call that compiles and links. This
wrapper stands first in PATH as cc. A call that links a shared library is
keyed by its arguments, less the output path, and by the preprocessed text of
its sources. A key seen before copies the stored library, and a new one runs
the real compiler and stores its result. Every other call, and any call whose
key cannot be formed, goes to the real compiler unchanged."""

import hashlib
import os
import shutil
import subprocess
import sys
from pathlib import Path

REAL_CC = os.environ.get("NSD_REAL_CC", "/usr/bin/cc")


def real(args):
    os.execv(REAL_CC, [REAL_CC] + args)


def main():
    args = sys.argv[1:]
    cache = os.environ.get("NSD_CC_CACHE", "")
    if not cache or "-shared" not in args or args.count("-o") != 1 or "-E" in args:
        real(args)
    at = args.index("-o")
    if at + 1 >= len(args):
        real(args)
    output = args[at + 1]
    rest = args[:at] + args[at + 2:]

    # The preprocessed text holds every header, so a changed header changes the key
    text = subprocess.run([REAL_CC, "-E", "-P"] + [a for a in rest if a != "-shared"],
                          capture_output=True)
    if text.returncode != 0:
        real(args)
    # Poppy names its build folder afresh in every run, so that folder is left
    # out of the key. The headers it holds are in the preprocessed text.
    folder = os.path.normpath(os.path.dirname(output) or ".")
    named = ["<build>" if os.path.normpath(a.removeprefix("-I")) == folder else a for a in rest]
    key = hashlib.sha256("\0".join([REAL_CC] + named).encode() + b"\0" + text.stdout).hexdigest()
    stored = Path(cache) / f"{key}.so"
    if stored.is_file():
        shutil.copyfile(stored, output)
        return 0

    status = subprocess.run([REAL_CC] + args).returncode
    if status == 0:
        Path(cache).mkdir(parents=True, exist_ok=True)
        partial = stored.with_suffix(f".{os.getpid()}")
        shutil.copyfile(output, partial)
        os.replace(partial, stored)
    return status


if __name__ == "__main__":
    sys.exit(main())
