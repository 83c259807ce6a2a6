#!/usr/bin/env python3
# RTL parameters for gate-level black boxes

import argparse
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path


def elaborate(file_list, top, overrides):
    with tempfile.TemporaryDirectory() as folder:
        dump = Path(folder) / "ast.json"
        command = ["slang", "-q", "-f", file_list, "--top", top, "--ast-json", str(dump)]
        for name, value in overrides.items():
            command += ["-G", f"{name}={value}"]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            sys.exit(f"gates params: slang failed on {top}\n{result.stderr[-2000:]}")
        return json.loads(dump.read_text())


def collect_bodies(node, bodies):
    if isinstance(node, dict):
        if node.get("kind") == "InstanceBody" and "addr" in node:
            bodies[node["addr"]] = node
        for value in node.values():
            collect_bodies(value, bodies)
    elif isinstance(node, list):
        for value in node:
            collect_bodies(value, bodies)


def resolve(body, bodies):
    # Repeated instances with the same parameters share one body, dumped once and
    # referred to by address afterwards
    if isinstance(body, dict):
        return body
    return bodies[int(body.split()[0])]


def signature(body):
    # Strip the addresses that slang puts in front of type names
    params = {}
    ports = {}
    for member in body["members"]:
        if member["kind"] == "Parameter" and member.get("isPort"):
            params[member["name"]] = (member["value"], member.get("isLocal", False))
        elif member["kind"] == "Port":
            ports[member["name"]] = (re.sub(r"^\d+ ", "", member["type"]), member["direction"])
    return params, ports


def find_instances(node, bodies, module, parents, unit, path, found):
    if isinstance(node, dict):
        if node.get("kind") == "Instance" and "body" in node:
            body = resolve(node["body"], bodies)
            here = f"{path}.{node['name']}"
            if body["name"] == module:
                found.append((here, unit, signature(body)))
            inner = body["name"] if body["name"] in parents else unit
            find_instances(body["members"], bodies, module, parents, inner, here, found)
            return
        kind = node.get("kind", "")
        inner_path = path
        if kind == "GenerateBlockArray":
            inner_path = f"{path}.{node.get('name', '')}"
        elif kind == "GenerateBlock":
            index = node.get("constructIndex")
            inner_path = f"{path}[{index}]" if index is not None else f"{path}.{node.get('name', '')}"
        for key, value in node.items():
            if key != "connections":
                find_instances(value, bodies, module, parents, unit, inner_path, found)
    elif isinstance(node, list):
        for value in node:
            find_instances(value, bodies, module, parents, unit, path, found)


def main():
    parser = argparse.ArgumentParser(description="Parameters of the RTL modules in black boxes")
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--unit", action="append", default=[], help="top module of a unit")
    parser.add_argument("fills", nargs="+",
                        help="module:parent[:name=value,...], the parent holding the box and "
                        "the parameters its netlist was synthesized with")
    args = parser.parse_args()

    # Elaborate the build once
    print(f"gates params: elaborating {args.top} from {args.file_list}", file=sys.stderr)
    design = elaborate(args.file_list, args.top, {})

    # Elaborate the parts without the build's top-level overrides, which would otherwise
    # land on each part's own parameters of the same name
    sources = tempfile.NamedTemporaryFile("w", suffix=".f", delete=False)
    for line in Path(args.file_list).read_text().splitlines():
        if not line.strip().startswith("-G"):
            sources.write(line + "\n")
    sources.close()
    part_list = sources.name
    bodies = {}
    collect_bodies(design, bodies)
    parents = set(args.unit) | {args.top}

    failed = False
    for fill in args.fills:
        module, parent, *given = fill.split(":")

        # Gather the instances the parent holds directly as black boxes
        found = []
        find_instances(design, bodies, module, parents, None, "", found)
        boxed = [item for item in found if item[1] == parent]
        if not boxed:
            print(f"gates params: {module} FAILED, no instance in {parent}", file=sys.stderr)
            failed = True
            continue
        wanted = boxed[0][2]
        differing = [path for path, _, sig in boxed[1:] if sig != wanted]
        for path in differing:
            print(f"gates params: {module} FAILED, {path} differs from {boxed[0][0]}",
                  file=sys.stderr)
        if differing:
            failed = True
            continue

        # Check the parameters the netlist was synthesized with against the build
        if given:
            synthesized = dict(item.split("=", 1) for item in given[0].split(",") if item)
            given_design = elaborate(part_list, module, synthesized)
            given_bodies = {}
            collect_bodies(given_design, given_bodies)
            given_found = []
            find_instances(given_design, given_bodies, module, set(), None, "", given_found)
            if given_found[0][2] != wanted:
                print(f"gates params: {module} FAILED, the netlist's parameters {synthesized} "
                      f"differ from {boxed[0][0]} in {parent}: {wanted[0]}", file=sys.stderr)
                failed = True
                continue

        # Override what differs from the RTL defaults
        default_design = elaborate(part_list, module, {})
        default_bodies = {}
        collect_bodies(default_design, default_bodies)
        top_found = []
        find_instances(default_design, default_bodies, module, set(), None, "", top_found)
        default_params, _ = top_found[0][2]
        overrides = {}
        for name, (value, local) in wanted[0].items():
            if not local and default_params.get(name, (None,))[0] != value:
                overrides[name] = value

        # Check the overridden module against the build, local parameters and ports too
        check_design = elaborate(part_list, module, overrides)
        check_bodies = {}
        collect_bodies(check_design, check_bodies)
        check_found = []
        find_instances(check_design, check_bodies, module, set(), None, "", check_found)
        if check_found[0][2] != wanted:
            print(f"gates params: {module} FAILED, overrides {overrides} do not reproduce "
                  f"{wanted}", file=sys.stderr)
            failed = True
            continue
        text = " ".join(f"{name}={value}" for name, value in overrides.items())
        print(f"gates params: {module} in {parent}, {len(boxed)} instances, "
              f"{'overrides ' + text if text else 'RTL defaults'}", file=sys.stderr)
        print(f"{module} {len(boxed)} {text}".rstrip())

    Path(part_list).unlink()
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
