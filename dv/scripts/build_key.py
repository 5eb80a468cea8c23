#!/usr/bin/env python3
"""Print a key for a Verilator build: the top module, the file list, every file's contents and the options."""

import hashlib
import os
import sys


def expand(path, digest, seen):
    """Add a file list and the files it names to the digest."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    digest.update(text.encode())
    tokens = text.split()
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token.startswith("//"):
            index += 1
            continue
        if token == "-f" and index + 1 < len(tokens):
            expand(tokens[index + 1], digest, seen)
            index += 2
            continue
        if token.startswith("+incdir+"):
            for folder in token[len("+incdir+"):].split("+"):
                if os.path.isdir(folder):
                    for name in sorted(os.listdir(folder)):
                        full = os.path.join(folder, name)
                        if os.path.isfile(full) and full not in seen:
                            seen.add(full)
                            with open(full, "rb") as data:
                                digest.update(data.read())
        elif os.path.isfile(token) and token not in seen:
            seen.add(token)
            with open(token, "rb") as data:
                digest.update(data.read())
        index += 1


def main():
    top, file_list, options = sys.argv[1], sys.argv[2], sys.argv[3:]
    digest = hashlib.sha1(top.encode())
    expand(file_list, digest, set())
    digest.update(" ".join(options).encode())

    # Add the files that coverage options name, such as its configuration
    for option in options:
        if os.path.isfile(option):
            with open(option, "rb") as data:
                digest.update(data.read())
    print(digest.hexdigest()[:16])


if __name__ == "__main__":
    main()
