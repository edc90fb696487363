"""Shared parts of the vector generators in dv/tests (gen_vectors.py, gen_macsec.py).

hexs() writes a byte string in the vector files' format; main() is the command line of a
generator: it writes the generator's output file, or with --check compares it.
"""
import argparse
import os


def hexs(b):
    """Lower-case hexadecimal of a byte string, "-" for the empty one."""
    return b.hex() if b else "-"


def main(tool, doc, file_name, what, header, render):
    """Write dv/tests/cases/<file_name> from render(), or compare it with --check.

    tool names the generator in its messages, doc is its docstring (the first line is the
    command's description), what names the file's items, header is the file's header
    template (its line count is left out of the item count). Returns the exit status.
    """
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    default = os.path.join(root, "dv", "tests", "cases", file_name)
    ap = argparse.ArgumentParser(description=doc.splitlines()[0])
    ap.add_argument("--out", default=default, help="output file (default: %(default)s)")
    ap.add_argument("--check", action="store_true",
                    help="compare with the output file instead of writing it")
    args = ap.parse_args()
    text = render()
    if args.check:
        with open(args.out, encoding="ascii") as f:
            if f.read() != text:
                print(f"{tool}: {args.out} differs from the generator output")
                return 1
        print(f"{tool}: {args.out} matches the generator output")
        return 0
    with open(args.out, "w", encoding="ascii") as f:
        f.write(text)
    print(f"{tool}: wrote {text.count(chr(10)) - header.count(chr(10))} {what} to {args.out}")
    return 0
