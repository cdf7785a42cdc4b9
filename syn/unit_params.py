import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("params", nargs="*", help="NAME=VALUE of the build")
    args = parser.parse_args()
    build = dict(param.split("=", 1) for param in args.params)

    # Parameters of the one instance of the unit, with the build's values
    # put in for the top's own parameter names.
    text = re.sub(r"//.*", "", open(args.top).read())
    match = re.search(rf"\b{args.unit}\s*(#\s*\((.*?)\))?\s*u_\w+\s*\(", text, re.S)
    if not match:
        sys.exit(f"unit_params: no instance of {args.unit} in {args.top}")
    values = []
    for name, expr in re.findall(r"\.(\w+)\s*\(([^()]*)\)", match.group(2) or ""):
        expr = expr.strip()
        expr = build.get(expr, expr)
        if not re.fullmatch(r"\d+", expr):
            sys.exit(f"unit_params: {args.unit}.{name} is '{expr}', not a number")
        values.append(f"{name}={expr}")
    print(" ".join(values))


if __name__ == "__main__":
    main()
