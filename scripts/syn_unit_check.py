#!/usr/bin/env python3
"""Checks that the unit runs of make synth cover every unit instance of kl_lpm in both builds.

Every instance in kl_lpm must match one unit of the list: the same module with the same value of
every parameter, as slang elaborates both. The unit parameters are read from the KL_UNIT_ variables
of the flow configuration.

Usage: syn_unit_check.py CONFIG FILE_LIST WORK_DIR UNIT...
"""

import json
import os
import re
import subprocess
import sys

SLANG = os.environ.get("SLANG", "slang")
BUILDS = {"a": "0", "b": "1"}


def config_variables(path):
    text = re.sub(r"\\\n", " ", open(path).read())
    variables = {}
    for line in text.splitlines():
        match = re.match(r"^(\w+)\s*:?=\s*(.*)$", line)
        if match:
            variables[match.group(1)] = match.group(2).strip()

    def expand(value):
        return re.sub(r"\$\((\w+)\)", lambda ref: expand(variables.get(ref.group(1), "")), value)

    return {name: expand(value) for name, value in variables.items()}


def unit_specs(config, units):
    variables = config_variables(config)
    specs = {}
    for unit in units:
        words = variables.get(f"KL_UNIT_{unit}", "").split()
        if not words:
            sys.exit(f"synth-check-units: KL_UNIT_{unit} is not set in {config}")
        specs[unit] = (words[0], list(zip(words[1::2], words[2::2])))
    return specs


def write_wrapper(path, specs):
    lines = ["module kl_syn_units;"]
    for unit, (module, params) in specs.items():
        overrides = ", ".join(f".{name}({value})" for name, value in params)
        lines.append(f"  {module} #({overrides}) u_{unit} ();" if overrides else
                     f"  {module} u_{unit} ();")
    lines.append("endmodule")
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def elaborate(file_list, wrapper, build, json_path):
    command = [SLANG, "--top", "kl_lpm", "--top", "kl_syn_units", "-G", f"BUILD_B={build}", "-f",
               file_list, wrapper, "-q", "-Wno-unconnected-port", "--ast-json", json_path,
               "--ast-json-scope", "kl_lpm", "--ast-json-scope", "kl_syn_units"]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"synth-check-units: slang failed for BUILD_B={build}\n{result.stdout}{result.stderr}")
    # one JSON object per scope, one after the other
    text = open(json_path).read()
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


def collect_bodies(node, bodies):
    stack = [node]
    while stack:
        item = stack.pop()
        if isinstance(item, dict):
            if item.get("kind") == "InstanceBody":
                bodies[str(item["addr"])] = item
            stack.extend(item.values())
        elif isinstance(item, list):
            stack.extend(item)


def parameters(body):
    return {p["name"]: p.get("value") for p in body.get("members", [])
            if p.get("kind") == "Parameter" and p.get("isPort") and not p.get("isLocal")}


def instances(scope, path, bodies):
    """Instances below a scope, as (path, module, parameters).

    slang writes an instance body once and names it by its address where it recurs, so a
    recurring body is looked up in bodies, every body written, by address.
    """
    found = []
    for member in scope.get("members", []):
        kind = member.get("kind")
        if kind == "Instance":
            body = member.get("body")
            if not isinstance(body, dict):
                body = bodies[str(body).split()[0]]
            found.append((f"{path}.{member['name']}", body["name"], parameters(body)))
        elif kind == "GenerateBlockArray":
            found.extend(instances(member, f"{path}.{member['name']}", bodies))
        elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
            name = member.get("name") or ""
            if member.get("branchKind") == "LoopIteration":
                found.extend(instances(member, f"{path}[{member['constructIndex']}]", bodies))
            else:
                found.extend(instances(member, f"{path}.{name}", bodies))
    return found


def tops(objects):
    return {root["name"]: root["body"] for root in objects if root.get("kind") == "Instance"}


def main():
    config, file_list, work, units = sys.argv[1], sys.argv[2], sys.argv[3], sys.argv[4:]
    os.makedirs(work, exist_ok=True)
    specs = unit_specs(config, units)
    wrapper = os.path.join(work, "kl_syn_units.sv")
    write_wrapper(wrapper, specs)

    errors = []
    used = set()
    for build_name, build in BUILDS.items():
        json_path = os.path.join(work, f"build_{build_name}.json")
        scopes = tops(elaborate(file_list, wrapper, build, json_path))
        os.remove(json_path)
        bodies = {}
        collect_bodies(list(scopes.values()), bodies)
        lpm = instances(scopes["kl_lpm"], "kl_lpm", bodies)
        runs = {path.rsplit(".u_", 1)[1]: (module, params)
                for path, module, params in instances(scopes["kl_syn_units"], "kl_syn_units", bodies)}
        for path, module, params in lpm:
            matches = [unit for unit, run in runs.items() if run == (module, params)]
            if matches:
                used.update(matches)
                print(f"build {build_name}: {path} ({module}) is synth-unit-{matches[0]}")
                continue
            errors.append(f"build {build_name}: {path} ({module}) has no unit run with its parameters")
            # the unit of the same module that differs in the fewest parameters
            closest = None
            for unit, (run_module, run_params) in runs.items():
                if run_module == module:
                    differ = [f"{name} {params[name]} in kl_lpm, {run_params.get(name)} in the run"
                              for name in params if params[name] != run_params.get(name)]
                    if closest is None or len(differ) < len(closest[1]):
                        closest = (unit, differ)
            if closest:
                errors.append(f"  synth-unit-{closest[0]} differs: " + "; ".join(closest[1]))
    for unit in units:
        if unit not in used:
            print(f"synth-unit-{unit} is no instance of kl_lpm (a part of one)")
    for error in errors:
        print(error if error.startswith(" ") else f"synth-check-units: FAILED, {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
