#!/usr/bin/env python3
"""Lines of logic of the RTL, testbenches, models and scripts, for the README's results."""

import re
import sys
from pathlib import Path

GROUPS = [
    ("RTL", ["rtl/*.sv", "rtl/*.svh"]),
    ("Top-level testbench", ["dv/tb/*.sv", "dv/tb/*.svh"]),
    ("Unit testbenches", ["dv/unit/**/*.sv", "dv/unit/**/*.svh"]),
    ("Formal harnesses", ["formal/**/*.sv"]),
    ("Murphi models", ["formal/**/*.m"]),
    ("Scripts", ["dv/**/*.py", "formal/**/*.py", "pnr/*.py", "pnr/*.tcl", "sw/*.py"]),
]
GUIDELINE = 600


def logic_lines(path):
    """Lines that are neither blank nor comments; block comments are followed across lines."""
    count = 0
    in_block = False
    hash_comments = path.suffix in (".py", ".tcl")
    line_comment = "--" if path.suffix == ".m" else "//"
    for line in path.read_text(errors="replace").splitlines():
        text = line.strip()
        if hash_comments:
            if text and not text.startswith("#"):
                count += 1
            continue
        code = ""
        while text:
            if in_block:
                end = text.find("*/")
                if end < 0:
                    text = ""
                else:
                    text = text[end + 2:]
                    in_block = False
            else:
                start = re.search(line_comment + r"|/\*", text)
                if not start:
                    code += text
                    text = ""
                elif start.group(0) != "/*":
                    code += text[:start.start()]
                    text = ""
                else:
                    code += text[:start.start()]
                    text = text[start.end():]
                    in_block = True
        if code.strip():
            count += 1
    return count


def main():
    root = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    over = []
    for title, patterns in GROUPS:
        files = sorted({p for pattern in patterns for p in root.glob(pattern) if p.is_file()})
        if not files:
            sys.exit(f"no files for {title}")
        total = 0
        for path in files:
            lines = logic_lines(path)
            total += lines
            if title == "RTL" and path.suffix == ".sv" and lines > GUIDELINE:
                over.append((path.relative_to(root), lines))
        print(f"{title}: {total} lines of logic in {len(files)} files")
    rtl = sorted(root.glob("rtl/*.sv"), key=lambda p: -logic_lines(p))
    print("Largest RTL modules: " + ", ".join(f"{p.name} {logic_lines(p)}" for p in rtl[:3]))
    for path, lines in over:
        print(f"past {GUIDELINE} lines of logic: {path} {lines}")


if __name__ == "__main__":
    main()
