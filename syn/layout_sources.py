#!/usr/bin/env python3
"""List the source files of one layout unit and whether each differs from HEAD.

usage: syn/layout_sources.py <unit> <revision>

The unit is elaborated with slang at both revisions, each with its own
syn/config.mk and syn/ydm_synth.f, and the files of both hierarchies are listed.
"""

import json
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path, PurePosixPath


def git(*args, check=True):
    return subprocess.run(["git", *args], capture_output=True, text=True, check=check)


def unit_config(config_text, unit):
    values = {}
    for line in config_text.splitlines():
        match = re.match(r"ydm_(top|params)_(\w+)\s*:=\s*(.*)$", line)
        if match and match.group(2) == unit:
            values[match.group(1)] = match.group(3).split()
    top = values.get("top", [f"ydm_{unit}"])[0]
    words = values.get("params", [])
    if any("$" in word for word in words):
        sys.exit(f"parameters of {unit} refer to a make variable, not handled")
    return top, list(zip(words[0::2], words[1::2]))


def walk(node, visit):
    # untaken generate branches hold instances too, so they are left out
    if isinstance(node, dict):
        if node.get("isUninstantiated"):
            return
        visit(node)
        for value in node.values():
            walk(value, visit)
    elif isinstance(node, list):
        for value in node:
            walk(value, visit)


def references(node, package_names):
    modules = set()
    packages = set()

    def visit(item):
        if item.get("kind") == "InstanceBody":
            modules.add(item["definition"].split()[-1])
        if item.get("kind") in ("WildcardImport", "ExplicitImport"):
            packages.add(item["package"].split()[-1])
        for value in item.values():
            if isinstance(value, str):
                packages.update(n for n in re.findall(r"(\w+)::", value) if n in package_names)

    walk(node, visit)
    return modules, packages


def unit_files(revision, unit):
    with tempfile.TemporaryDirectory() as tree:
        archive = subprocess.run(["git", "archive", revision, "rtl", "syn"], capture_output=True, check=True)
        subprocess.run(["tar", "-x", "-C", tree], input=archive.stdout, check=True)
        syn = Path(tree) / "syn"
        top, params = unit_config((syn / "config.mk").read_text(), unit)
        ast = syn / "ast.json"
        command = ["slang", "-q", "-F", "ydm_synth.f", "-I", "../rtl/include", "-D", "YDM_ASAP7_MACROS",
                   "--ignore-unknown-modules", "--top", top, "--ast-json", str(ast), "--ast-json-source-info"]
        command += [f"-G{name}={value}" for name, value in params]
        result = subprocess.run(command, cwd=syn, capture_output=True, text=True)
        if result.returncode != 0 or not ast.exists():
            sys.exit(f"slang failed on {unit} at {revision}:\n{result.stdout}{result.stderr}")
        data = json.loads(ast.read_text())

        definition_files = {d["name"]: d["source_file"] for d in data["definitions"]}
        package_nodes = {}
        for unit_node in data["design"]["members"]:
            for member in unit_node.get("members", []):
                if member.get("kind") == "Package":
                    package_nodes[member["name"]] = member
        instances = [m for m in data["design"]["members"] if m.get("kind") == "Instance"]
        modules, packages = references(instances, package_nodes)

        # packages that use other packages
        pending = list(packages)
        while pending:
            _, more = references(package_nodes[pending.pop()], package_nodes)
            pending += sorted(more - packages)
            packages |= more

        files = {definition_files[m] for m in modules}
        files |= {package_nodes[p]["source_file"] for p in packages}

        def normal(path):
            return str(PurePosixPath(*Path(syn, path).resolve().relative_to(Path(tree).resolve()).parts))

        files = {normal(f) for f in files}
        for source in sorted(files):
            text = (Path(tree) / source).read_text()
            for name in re.findall(r'^\s*`include\s+"([^"]+)"', text, re.M):
                for folder in (Path(tree, source).parent, Path(tree, "rtl/include")):
                    if (folder / name).exists():
                        files.add(normal(folder / name))
                        break
                else:
                    sys.exit(f"include {name} of {source} not found at {revision}")
        return top, params, files


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__.strip().splitlines()[2])
    unit, revision = sys.argv[1:]
    os.chdir(git("rev-parse", "--show-toplevel").stdout.strip())
    revision = git("rev-parse", "--short", f"{revision}^{{commit}}").stdout.strip()
    head = git("rev-parse", "--short", "HEAD").stdout.strip()
    old_top, old_params, old_files = unit_files(revision, unit)
    new_top, new_params, new_files = unit_files("HEAD", unit)
    print(f"{unit} at {revision}: {old_top} {old_params}")
    if (old_top, old_params) != (new_top, new_params):
        print(f"{unit} at HEAD {head}: {new_top} {new_params}")

    for source in sorted(old_files | new_files):
        if source not in old_files:
            state = "used at HEAD only"
        elif source not in new_files:
            state = "used at revision only"
        elif git("diff", "--quiet", revision, "HEAD", "--", source, check=False).returncode:
            state = "differs"
        else:
            state = "same"
        print(f"  {source:45} {state}")


if __name__ == "__main__":
    main()
