#!/usr/bin/env python3
# File list helper
"""Read the project's .f file lists and write them with absolute paths.

The lists name sources, +incdir+ and +define+ lines relative to the
repository root, one entry a line. Every tool of the flow reads the
expanded copy, so a flow may run from any folder and on a copy of rtl/.
"""

import argparse
import re
import sys
from pathlib import Path

MACRO_PREFIX = "fakeram7_"


class ListError(Exception):
    pass


def read_list(root, name, seen=None):
    """Return (options, sources) of one list, nested lists included."""
    root = Path(root).resolve()
    path = root / name
    seen = seen if seen is not None else set()
    if path in seen:
        raise ListError(f"{name}: list includes itself")
    seen.add(path)
    if not path.is_file():
        raise ListError(f"{name}: file list is missing")
    options = []
    sources = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.split("//")[0].strip()
        if not line or line.startswith("#"):
            continue
        where = f"{name}:{number}"
        if line.startswith("+incdir+"):
            for folder in line[len("+incdir+"):].split("+"):
                if folder:
                    options.append(f"+incdir+{root / folder}")
        elif line.startswith("+define+"):
            options.append(line)
        elif line.startswith("-f ") or line.startswith("-F "):
            nested_options, nested_sources = read_list(root, line[3:].strip(), seen)
            options += nested_options
            sources += nested_sources
        elif line.startswith("-") or line.startswith("+"):
            raise ListError(f"{where}: unsupported option {line!r}")
        else:
            source = root / line
            if not source.is_file():
                raise ListError(f"{where}: listed file {line} is missing")
            sources.append(source)
    return options, sources


def modules_in(sources):
    """Return the module names that the sources declare."""
    names = []
    pattern = re.compile(r"^\s*module\s+(?:automatic\s+|static\s+)?(\w+)", re.M)
    for source in sources:
        names += pattern.findall(Path(source).read_text(errors="replace"))
    return names


def write_list(options, sources, out):
    out = Path(out)
    out.parent.mkdir(parents=True, exist_ok=True)
    lines = list(dict.fromkeys(options)) + [str(s) for s in sources]
    out.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".", help="repository root the list paths start from")
    commands = parser.add_subparsers(dest="command", required=True)

    expand = commands.add_parser("expand", help="write a list with absolute paths")
    expand.add_argument("lists", nargs="+")
    expand.add_argument("-o", "--out", required=True)

    has = commands.add_parser("has-module", help="exit 0 if a list declares the module")
    has.add_argument("list")
    has.add_argument("module")

    macros = commands.add_parser("macros", help="print the macro modules a list declares")
    macros.add_argument("list")

    sources = commands.add_parser("sources", help="print the sources of a list")
    sources.add_argument("list")

    same = commands.add_parser("same-sources", help="check that lists name the same sources")
    same.add_argument("lists", nargs="+")

    args = parser.parse_args()
    try:
        if args.command == "expand":
            options, files = [], []
            for name in args.lists:
                more_options, more_files = read_list(args.root, name)
                options += more_options
                files += more_files
            write_list(options, files, args.out)
        elif args.command == "has-module":
            _, files = read_list(args.root, args.list)
            return 0 if args.module in modules_in(files) else 1
        elif args.command == "macros":
            _, files = read_list(args.root, args.list)
            for name in modules_in(files):
                if name.startswith(MACRO_PREFIX):
                    print(name)
        elif args.command == "sources":
            _, files = read_list(args.root, args.list)
            for source in files:
                print(source)
        elif args.command == "same-sources":
            first = read_list(args.root, args.lists[0])[1]
            for name in args.lists[1:]:
                other = read_list(args.root, name)[1]
                if other != first:
                    raise ListError(f"{name} and {args.lists[0]} name different sources")
    except ListError as error:
        print(f"filelist: error: {error}", file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
