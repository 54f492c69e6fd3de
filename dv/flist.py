#!/usr/bin/env python3
"""Print a file list with nested lists expanded and paths made absolute."""

import sys

from run import collect


class Arguments:
    def __init__(self, lists):
        self.filelist = lists
        self.sources = []
        self.define = []


def main():
    items = collect(Arguments(sys.argv[1:]))
    for definition in items["defines"]:
        print(f"+define+{definition}")
    for include in items["includes"]:
        print(f"+incdir+{include}")
    for source in items["sources"]:
        print(source)


if __name__ == "__main__":
    main()
