#!/usr/bin/env python3
# =============================================================================
# equiv_units.py : eqcheck of a kept-border netlist, one job per unit
# =============================================================================
# Usage: tools/equiv_units.py NETLIST FILE_LIST OUT_DIR [NAME=VALUE..]
# Walks the kept modules of the netlist from its top. Each one is proved
# against its own RTL with its kept children as black boxes, so the top and
# every unit with children prove their glue only. The parameters of a child
# come from the black boxes of its parent's reference. EQUIV_JOBS jobs run at
# once. A job's wall budget is EQUIV_WALL_BASE seconds plus EQUIV_WALL_PER_100K
# for every 100,000 cells of the module's own logic. EQUIV_ONLY names the jobs
# to run, and EQUIV_PLAN_ONLY writes the plan alone.
import hashlib
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from cells_per_instance import read_netlist  # noqa: E402

TOOLS = os.path.dirname(os.path.abspath(__file__))
RUN_JOB = os.path.join(TOOLS, "equiv.sh")
BOX_COMMENT = re.compile(r"^//\s*(\S+?)__([0-9a-f]+):\s*(\S+)\s*#\((.*)\)\s*$")
BOX_PARAMETER = re.compile(r"\.(\w+)\(([^()]*)\)")
LITERAL = re.compile(r"^(\d+)'(s?)([hdbo])([0-9a-fA-F_xzXZ]+)$")


def fail(message):
    print(f"equiv_units: {message}", file=sys.stderr)
    sys.exit(1)


def environment_number(name, default):
    value = os.environ.get(name, "")
    return int(value) if value else default


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------
def module_texts(path):
    texts = {}
    header = re.compile(r"^module\s+(\S+?)\s*\(")
    current = None
    lines = []
    with open(path) as handle:
        for line in handle:
            match = header.match(line)
            if match:
                current = match.group(1)
                lines = []
            if current is not None:
                lines.append(line)
            if line.startswith("endmodule") and current is not None:
                texts[current] = "".join(lines)
                current = None
    return texts


def rtl_name(netlist_name):
    return re.sub(r"(\$v?\d+|__[0-9a-f]+)$", "", netlist_name.lstrip("\\"))


def own_cells(entry):
    return sum(count for kind, count in entry["cells"].items() if not kind.startswith("RM_"))


def own_macros(entry):
    return sum(count for kind, count in entry["cells"].items() if kind.startswith("RM_"))


def kept_tree(modules, top):
    order = []
    parents = {}
    queue = [top]
    while queue:
        name = queue.pop(0)
        if name in order:
            continue
        order.append(name)
        for kind, instance in modules[name]["children"]:
            if kind not in modules:
                fail(f"instance {instance} of {name} has the type {kind}, which is neither a cell nor a module")
            parents.setdefault(kind, []).append((name, instance))
            queue.append(kind)
    return order, parents


def instance_paths(name, parents, top):
    if name == top:
        return [top]
    return [f"{path}/{instance}" if path != top else instance
            for parent, instance in parents[name] for path in instance_paths(parent, parents, top)]


def write_candidate(texts, modules, name, path, boxes):
    # The module alone: its kept children stay as instances of black boxes,
    # each renamed to the box of its reference (a variant or a set of
    # parameters has a name of its own there).
    text = texts[name]
    for kind, instance in modules[name]["children"]:
        box = boxes[instance][0]
        written = "\\" + instance + " " if needs_escape(instance) else instance + " "
        pattern = r"^(\s+)" + re.escape(kind) + r"(\s+)" + re.escape(written)
        text, count = re.subn(pattern, r"\g<1>" + box.replace("\\", r"\\") + r"\g<2>" + written.replace("\\", r"\\"),
                              text, count=1, flags=re.M)
        if count != 1:
            fail(f"instance {instance} of {kind} not found in module {name}")
    with open(path, "w") as handle:
        handle.write(text)


def needs_escape(identifier):
    return re.fullmatch(r"[A-Za-z_][\w$]*", identifier) is None


# -----------------------------------------------------------------------------
# Parameters of the children, from the black boxes of the parent's reference
# -----------------------------------------------------------------------------
def literal_value(text):
    text = text.strip()
    match = LITERAL.match(text)
    if not match:
        return text
    width, signed, base, digits = match.groups()
    digits = digits.replace("_", "")
    if re.search(r"[xzXZ]", digits):
        fail(f"parameter value {text} holds x or z")
    value = int(digits, {"h": 16, "d": 10, "b": 2, "o": 8}[base])
    if signed and value >= 1 << (int(width) - 1):
        value -= 1 << int(width)
    return str(value)


def box_parameters(boxes_path):
    found = {}
    with open(boxes_path) as handle:
        for line in handle:
            plain = re.match(r"^module\s+([\w$]+)\s*\(", line)
            if plain:
                found.setdefault(plain.group(1), [])
            match = BOX_COMMENT.match(line.strip())
            if match:
                box = f"{match.group(1)}__{match.group(2)}"
                found[box] = [f"{key}={literal_value(value)}"
                              for key, value in BOX_PARAMETER.findall(match.group(4))]
    return found


def box_instances(reference_path, boxes):
    # Instance name to box name, from the instances of the boxes in the
    # reference, whose names are those of the RTL and of the netlist
    found = {}
    instance = re.compile(r"^\s+([\w$]+)\s+(\\\S+|[\w$]+)\s*\(")
    with open(reference_path) as handle:
        for line in handle:
            match = instance.match(line)
            if match and match.group(1) in boxes:
                found[match.group(2).lstrip("\\")] = match.group(1)
    return found


def probe(job, file_list, out_dir, libraries):
    # The reference of the job itself, with its boxes named by parameters
    folder = os.path.join(out_dir, "probe", job["name"])
    os.makedirs(folder, exist_ok=True)
    command = ["gatesyn", "ref", "--top", job["rtl"], "--boxes-by-parameters",
               "-o", os.path.join(folder, "ref.v"), "--findings", os.path.join(folder, "findings.txt")]
    for library in libraries:
        command += ["--lib", library]
    for box in job["boxes"]:
        command += ["--blackbox", box]
    for parameter in job["parameters"]:
        command += ["-G", parameter]
    command += ["-f", file_list]
    with open(os.path.join(folder, "ref.log"), "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0:
        fail(f"the reference of {job['rtl']} for its children's parameters failed, see {folder}/ref.log")
    parameters = box_parameters(os.path.join(folder, "ref.v.boxes"))
    instances = box_instances(os.path.join(folder, "ref.v"), parameters)
    return {instance: (box, parameters[box]) for instance, box in instances.items()}


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------
def run_job(job, file_list, out_dir):
    folder = os.path.join(out_dir, "jobs", job["name"])
    env = dict(os.environ)
    env["EQUIV_WALL"] = str(job["wall"])
    env["EQUIV_NETLIST_TOP"] = job["netlist_top"]
    env["EQUIV_BOXES"] = " ".join(job["boxes"])
    if not job["reset"]:
        env["EQUIV_RESET"] = ""
    os.makedirs(os.path.join(out_dir, "logs"), exist_ok=True)
    log_path = os.path.join(out_dir, "logs", job["name"] + ".log")
    start = time.time()
    with open(log_path, "w") as log:
        status = subprocess.run([RUN_JOB, job["rtl"], file_list, job["candidate"], folder] + job["parameters"],
                                stdout=log, stderr=subprocess.STDOUT, env=env).returncode
    seconds = time.time() - start
    fields = {}
    result = os.path.join(folder, "result.txt")
    if os.path.exists(result):
        with open(result) as handle:
            for line in handle:
                key, _, value = line.partition(" ")
                fields[key] = value.strip()
    exit_status = fields.get("exit", "")
    if status == 0 and fields.get("verdict", "").startswith("Verdict: EQUIVALENT"):
        outcome = "equivalent"
    elif exit_status == "1":
        outcome = "different"
    elif exit_status in ("2", "124"):
        outcome = "no-answer"
    else:
        outcome = "error"
    print(f"equiv_units: {job['name']} {outcome} in {seconds:.0f} s", flush=True)
    return outcome, seconds


def main():
    if len(sys.argv) < 4:
        fail("usage: equiv_units.py NETLIST FILE_LIST OUT_DIR [NAME=VALUE..]")
    netlist, file_list, out_dir = sys.argv[1:4]
    parameters = sys.argv[4:]
    top = os.environ.get("EQUIV_TOP", "rdg_top")
    jobs_at_once = environment_number("EQUIV_JOBS", 2)
    wall_base = environment_number("EQUIV_WALL_BASE", 600)
    wall_per_100k = environment_number("EQUIV_WALL_PER_100K", 240)
    only = os.environ.get("EQUIV_ONLY", "").split()
    pdk = os.path.join(os.environ["PDK_ROOT"], "ihp-sg13g2", "libs.ref")
    libraries = [os.path.join(pdk, "sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib")]
    sram = os.path.join(pdk, "sg13g2_sram/lib")
    libraries += sorted(os.path.join(sram, name) for name in os.listdir(sram)
                        if name.startswith("RM_IHPSG13_") and name.endswith("_slow_1p08V_125C.lib"))

    for path in (netlist, file_list, RUN_JOB):
        if not os.path.isfile(path):
            fail(f"{path} is missing")
    modules = read_netlist(netlist)
    texts = module_texts(netlist)
    if top not in modules:
        fail(f"no module {top} in {netlist}")
    order, parents = kept_tree(modules, top)
    os.makedirs(os.path.join(out_dir, "in"), exist_ok=True)
    passed = os.path.join(out_dir, "passed.txt")
    if os.path.exists(passed):
        os.remove(passed)

    # Plan, from the top down so that each parent gives its children's values
    jobs = []
    values = {top: parameters}
    for name in order:
        entry = modules[name]
        if name not in values:
            fail(f"no parameters were found for {name}")
        cells = own_cells(entry)
        job = {
            "name": name.replace("$", "_"),
            "rtl": rtl_name(name),
            "netlist_top": name,
            "boxes": sorted({rtl_name(kind) for kind, _ in entry["children"]}),
            "parameters": values[name],
            "cells": cells,
            "macros": own_macros(entry),
            "reset": re.search(r"^\s*input\s+i_rst_n\s*;", texts[name], re.M) is not None,
            "wall": wall_base + (wall_per_100k * cells + 99_999) // 100_000,
            "candidate": os.path.join(out_dir, "in", name.replace("$", "_") + ".v"),
            "instances": ",".join(instance_paths(name, parents, top)),
        }
        boxes = {}
        if entry["children"]:
            boxes = probe(job, file_list, out_dir, libraries)
            for kind, instance in entry["children"]:
                if instance not in boxes:
                    fail(f"the reference of {job['rtl']} has no black box for the instance {instance}")
                box_values = boxes[instance][1]
                if values.setdefault(kind, box_values) != box_values:
                    fail(f"{kind} stands for several sets of parameters; each set needs a module of its own")
        write_candidate(texts, modules, name, job["candidate"], boxes)
        jobs.append(job)

    with open(os.path.join(out_dir, "plan.txt"), "w") as handle:
        handle.write(f"{'job':<26} {'module':<22} {'cells':>9} {'macros':>6} {'wall':>6}  instance; boxes; parameters\n")
        for job in jobs:
            handle.write(f"{job['name']:<26} {job['rtl']:<22} {job['cells']:>9} {job['macros']:>6} {job['wall']:>6}  "
                         f"{job['instances']}; {' '.join(job['boxes']) or '-'}; {' '.join(job['parameters']) or '-'}\n")
    if os.environ.get("EQUIV_PLAN_ONLY"):
        print(f"equiv_units: plan written to {out_dir}/plan.txt, no job run")
        return
    if only:
        jobs = [job for job in jobs if job["name"] in only]
        if not jobs:
            fail(f"EQUIV_ONLY names no job of the plan: {' '.join(only)}")

    # Largest first, a few at a time
    ordered = sorted(jobs, key=lambda job: -job["cells"])
    with ThreadPoolExecutor(max_workers=jobs_at_once) as pool:
        results = dict(zip((job["name"] for job in ordered),
                           pool.map(lambda job: run_job(job, file_list, out_dir), ordered)))

    summary = os.path.join(out_dir, "summary.txt")
    failed = 0
    with open(summary, "w") as handle:
        handle.write(f"{'unit':<26} {'cells':>9} {'macros':>6}  {'result':<11} {'time':>7}  instance\n")
        for job in jobs:
            outcome, seconds = results[job["name"]]
            failed += outcome != "equivalent"
            handle.write(f"{job['name']:<26} {job['cells']:>9} {job['macros']:>6}  {outcome:<11} {seconds:>5.0f} s"
                         f"  {job['instances']}\n")
    with open(summary) as handle:
        print(handle.read(), end="")
    if failed:
        fail(f"{failed} of {len(jobs)} jobs did not prove equivalence, see {summary}")
    if only:
        print(f"equiv_units: the {len(jobs)} jobs of EQUIV_ONLY are equivalent; the others were not run")
        return

    # The routed check takes the netlist that this file names as proved
    with open(netlist, "rb") as handle:
        digest = hashlib.sha256(handle.read()).hexdigest()
    with open(passed, "w") as handle:
        handle.write(f"sha256 {digest} {os.path.abspath(netlist)}\n")
    print(f"equiv_units: all {len(jobs)} jobs equivalent")


if __name__ == "__main__":
    main()
