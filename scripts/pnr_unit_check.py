#!/usr/bin/env python3
"""Checks that the layouts of make pnr cover every unit instance of kl_lpm's 1K-line build.

Every instance of kl_lpm, in both builds, must be one layout: the same module with the same value
of every parameter, as slang elaborates both. Where that layout keeps instances as black boxes,
each boxed instance must exist in the unit and be its part layout, checked the same way, down to
layouts without boxes. The layouts are read from syn/layouts.mk through make.

Usage: pnr_unit_check.py LAYOUTS_MK FILE_LIST WORK_DIR LAYOUT...
"""

import os
import subprocess
import sys

from syn_unit_check import collect_bodies, parameters, tops

SLANG = os.environ.get("SLANG", "slang")
BUILDS = {"a": "0", "b": "1"}
SIZES = ["ROOT_FENCE_LINES=1024", "ROOT_RUN_LINES=1024", "STAGE_FENCE_LINES='{8{1024}}",
         "STAGE_RUN_LINES='{8{1024}}"]


def layout_specs(layouts_mk, layouts):
    rules = ["include " + layouts_mk, "print:"]
    for layout in layouts:
        rules.append(f"\t@echo \"{layout}|$(KL_PNR_{layout})|$(KL_PNR_BOXES_{layout})\"")
    result = subprocess.run(["make", "-s", "-f", "-", "print"], input="\n".join(rules) + "\n",
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"pnr-check-units: make could not read {layouts_mk}\n{result.stderr}")
    specs = {}
    for line in result.stdout.splitlines():
        layout, spec, boxes = line.split("|")
        words = spec.split()
        if not words:
            sys.exit(f"pnr-check-units: KL_PNR_{layout} is not set in {layouts_mk}")
        specs[layout] = (words[0], list(zip(words[1::2], words[2::2])),
                         [box.split("=", 1) for box in boxes.split()])
    return specs


def write_wrapper(path, specs):
    lines = ["module kl_pnr_layouts;"]
    for layout, (module, params, _) in specs.items():
        overrides = ", ".join(f".{name}({value})" for name, value in params)
        lines.append(f"  {module} #({overrides}) u_{layout} ();" if overrides else
                     f"  {module} u_{layout} ();")
    lines.append("endmodule")
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def elaborate(file_list, wrapper, build, json_path):
    command = [SLANG, "--top", "kl_lpm", "--top", "kl_pnr_layouts", "-G", f"BUILD_B={build}"]
    for size in SIZES:
        command += ["-G", size]
    command += ["-f", file_list, wrapper, "-q", "-Wno-unconnected-port", "--ast-json", json_path,
                "--ast-json-scope", "kl_lpm", "--ast-json-scope", "kl_pnr_layouts"]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"pnr-check-units: slang failed for BUILD_B={build}\n{result.stdout}{result.stderr}")
    import json
    text = open(json_path).read()
    os.remove(json_path)
    decoder = json.JSONDecoder()
    objects = []
    position = 0
    while position < len(text):
        if text[position].isspace() or text[position] in "[],":
            position += 1
            continue
        value, position = decoder.raw_decode(text, position)
        objects.append(value)
    return objects


def children(scope, path, bodies):
    """Instances below a scope, as {relative path: (module, parameters, body)}."""
    found = {}
    for member in scope.get("members", []):
        kind = member.get("kind")
        if kind == "Instance":
            body = member.get("body")
            if not isinstance(body, dict):
                body = bodies[str(body).split()[0]]
            found[path + member["name"]] = (body["name"], parameters(body), body)
        elif kind == "GenerateBlockArray":
            found.update(children(member, f"{path}{member['name']}", bodies))
        elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
            if member.get("branchKind") == "LoopIteration":
                found.update(children(member, f"{path}[{member['constructIndex']}].", bodies))
            else:
                found.update(children(member, f"{path}{member.get('name') or ''}.", bodies))
    return found


def below(body, bodies):
    """Every instance below a body, by path relative to it."""
    found = {}
    for path, (module, params, child) in children(body, "", bodies).items():
        found[path] = (module, params, child)
        for sub, value in below(child, bodies).items():
            found[f"{path}.{sub}"] = value
    return found


def main():
    layouts_mk, file_list, work, layouts = sys.argv[1], sys.argv[2], sys.argv[3], sys.argv[4:]
    os.makedirs(work, exist_ok=True)
    specs = layout_specs(layouts_mk, layouts)
    wrapper = os.path.join(work, "kl_pnr_layouts.sv")
    write_wrapper(wrapper, specs)

    errors = []
    used = set()
    for build_name, build in BUILDS.items():
        scopes = tops(elaborate(file_list, wrapper, build, os.path.join(work, "ast.json")))
        bodies = {}
        collect_bodies(list(scopes.values()), bodies)
        runs = {path[2:]: (module, params)
                for path, (module, params, _) in children(scopes["kl_pnr_layouts"], "", bodies).items()}

        def match(path, module, params, body):
            matches = [layout for layout, run in runs.items() if run == (module, params)]
            if not matches:
                errors.append(f"build {build_name}: {path} ({module}) has no layout with its parameters")
                return
            layout = matches[0]
            used.add(layout)
            print(f"build {build_name}: {path} ({module}) is pnr-{layout}")
            boxes = specs[layout][2]
            if not boxes:
                return
            inside = below(body, bodies)
            for box_path, part in boxes:
                if part not in specs:
                    errors.append(f"pnr-{layout} boxes {box_path} as {part}, which is no layout")
                    continue
                if box_path not in inside:
                    errors.append(f"build {build_name}: pnr-{layout} boxes {box_path}, which is not "
                                  f"an instance of {path}")
                    continue
                box_module, box_params, box_body = inside[box_path]
                if (box_module, box_params) != runs[part]:
                    errors.append(f"build {build_name}: {path}.{box_path} ({box_module}) is not "
                                  f"pnr-{part}")
                    continue
                match(f"{path}.{box_path}", box_module, box_params, box_body)

        for path, (module, params, body) in children(scopes["kl_lpm"], "", bodies).items():
            match(f"kl_lpm.{path}", module, params, body)
    for layout in layouts:
        if layout not in used:
            errors.append(f"pnr-{layout} is neither an instance of kl_lpm nor a part of one")
    for error in errors:
        print(f"pnr-check-units: FAILED, {error}")
    if not errors:
        print(f"pnr-check-units: {len(used)} layouts cover every instance of kl_lpm in both builds")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
