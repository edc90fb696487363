#!/usr/bin/env python3
"""unit_params.py CONFIG UNIT [INSTANCE]: the parameters of UNIT as jice_top gives them.

Elaborates jice_top with the values of cfg/CONFIG.cfg in slang (the flow's front end, with the
flow's defines), finds the instance of module UNIT in it and prints one line: the instance's
path, then every non-local parameter of UNIT as NAME VALUE pairs (decimal), whether jice_top
sets it or leaves it at its default, for VERILOG_TOP_PARAMS. Then elaborates UNIT alone with
exactly those values and compares every parameter, local ones included, with the instance in
jice_top. Fails (exit 1, reason on stderr) when slang fails; when a line of the configuration
is not a parameter of jice_top or jice_top does not take its value (slang, like the flow's
front end, ignores a -G name that the top does not have); when UNIT is not in jice_top; when
it is there more than once and INSTANCE does not name one of its instances (instance path
below jice_top, e.g. u_outseq_il); when a parameter is a type or its value is not an integer;
and when the unit alone differs from the instance in any parameter. UNIT jice_top makes only
the configuration check and prints jice_top's parameters. Run from the repository root.
"""
import json
import os
import re
import subprocess
import sys
import tempfile

# As syn/config.mk and the flow's read_slang: defines, compatibility mode, RAM macros as black
# boxes (their Liberty views stand for them in the flow).
SLANG = ["slang", "-q", "-DJICE_ASAP7", "-DSYNTHESIS", "--compat=vcs", "--ignore-unknown-modules",
         "-f", "rtl/jice.f"]
VALUE = re.compile(r"^(-?)(?:(\d+)'s?([bodh]))?([0-9a-fA-F_]+)$")
BASE = {"b": 2, "o": 8, "d": 10, "h": 16, None: 10}


def die(msg):
    sys.stderr.write(f"unit_params: FAIL: {msg}\n")
    sys.exit(1)


def elaborate(top, gflags, tmp):
    """The AST of top (slang --ast-json, scope top) with the -G overrides given."""
    out = os.path.join(tmp, f"{top}.json")
    cmd = SLANG + ["--top", top] + gflags + ["--ast-json", out, "--ast-json-scope", top]
    run = subprocess.run(cmd, capture_output=True, text=True)
    if run.returncode != 0 or not os.path.isfile(out):
        die(f"slang could not elaborate {top} (status {run.returncode}):\n{run.stdout}{run.stderr}")
    with open(out) as f:
        return json.load(f)


def instances(node, path, found, bodies):
    """Every instance below node as (path, body), skipping unbuilt generate blocks. slang writes
    a body shared by instances of equal parameters once, then as "address name"."""
    if isinstance(node, list):
        for n in node:
            instances(n, path, found, bodies)
        return
    if not isinstance(node, dict) or node.get("isUninstantiated"):
        return
    kind = node.get("kind")
    if kind == "InstanceBody":
        bodies[str(node["addr"])] = node
    if kind == "Instance":
        path = path + [node["name"]]
        found.append((".".join(path), node["body"]))
    if kind == "GenerateBlock" and node.get("name"):
        path = path + [node["name"]]
    if kind == "GenerateBlockArray":
        for blk in node.get("members", []):
            if blk.get("kind") == "GenerateBlock" and not blk.get("isUninstantiated"):
                name = f"{node['name']}[{blk['constructIndex']}]"
                instances(blk.get("members", []), path + [name], found, bodies)
        return
    for key, val in node.items():
        if key != "connections":
            instances(val, path, found, bodies)


def params(body):
    """(name, local, value) of every parameter of an instance body; a type parameter fails."""
    out = []
    for m in body.get("members", []):
        if m.get("kind") == "TypeParameter":
            die(f"{body['name']}: type parameter {m['name']} cannot be passed to the flow")
        if m.get("kind") == "Parameter":
            out.append((m["name"], m["isLocal"], m.get("value", "")))
    return out


def decimal(name, value):
    v = VALUE.match(value.replace(" ", ""))
    if not v:
        die(f"parameter {name} = {value} is not an integer the flow can pass")
    num = int(v.group(4).replace("_", ""), BASE[v.group(3)])
    return -num if v.group(1) else num


def check_config(cfg, gflags, top):
    """Every -GNAME=VALUE of the configuration names a parameter of jice_top that took VALUE."""
    got = {n: v for n, local, v in params(top["body"]) if not local}
    for flag in gflags:
        name, value = flag[2:].split("=", 1)
        if name not in got:
            die(f"cfg/{cfg}.cfg sets {name}, which is not a parameter of jice_top")
        if decimal(name, got[name]) != decimal(name, value):
            die(f"cfg/{cfg}.cfg sets {name} = {value}, jice_top elaborates it as {got[name]}")


def main():
    if len(sys.argv) not in (3, 4):
        die("usage: unit_params.py CONFIG UNIT [INSTANCE]")
    cfg, unit = sys.argv[1], sys.argv[2]
    inst = sys.argv[3] if len(sys.argv) == 4 else ""
    run = subprocess.run(["scripts/cfg_params.sh", f"cfg/{cfg}.cfg", "gflag"],
                         capture_output=True, text=True)
    if run.returncode != 0:
        die(f"cannot read cfg/{cfg}.cfg: {run.stderr.strip()}")
    top_g = [g for f in run.stdout.split() for g in ("-G", f[2:])]
    with tempfile.TemporaryDirectory() as tmp:
        top = elaborate("jice_top", top_g, tmp)
        check_config(cfg, run.stdout.split(), top)
        if unit == "jice_top":
            top_p = [(n, decimal(n, v)) for n, local, v in params(top["body"]) if not local]
            print("jice_top", " ".join(f"{n} {v}" for n, v in top_p))
            return
        found, bodies = [], {}
        instances(top["body"].get("members", []), [], found, bodies)
        found = [(p, b if isinstance(b, dict) else bodies[b.split()[0]]) for p, b in found]
        mine = [(p, b) for p, b in found if b["name"] == unit]
        paths = [p for p, _ in mine]
        if not mine:
            die(f"{unit} is not instantiated in jice_top ({cfg})")
        if inst:
            mine = [(p, n) for p, n in mine if p == inst]
            if not mine:
                die(f"{inst} is not an instance of {unit} in jice_top; its instances: "
                    + ", ".join(paths))
        elif len(mine) > 1:
            die(f"{unit} has {len(mine)} instances in jice_top ({', '.join(paths)}): name the "
                f"one to build ({unit}:<instance>)")
        path, body = mine[0]
        ref = params(body)
        given = [(n, decimal(n, v)) for n, local, v in ref if not local]
        unit_g = [g for n, v in given for g in ("-G", f"{n}={v}")]
        alone = params(elaborate(unit, unit_g, tmp)["body"])
    r = {n: v for n, _, v in ref}
    a = {n: v for n, _, v in alone}
    diff = [f"{n}: {r.get(n, 'none')} in jice_top.{path}, {a.get(n, 'none')} alone"
            for n in sorted(set(r) | set(a)) if r.get(n) != a.get(n)]
    if diff:
        die(f"{unit} alone is not built as jice_top.{path} ({cfg}):\n  " + "\n  ".join(diff))
    print(path, " ".join(f"{n} {v}" for n, v in given))


if __name__ == "__main__":
    main()
