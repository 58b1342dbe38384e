#!/usr/bin/env python3

import argparse
import os
import re
import subprocess
import sys

MODULE_RE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
INSTANCE_RE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(#\(.*\)\s+)?(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$")
PARAM_RE = re.compile(r"\.(\w+)\((.*?)\)(?:,\s*|$)")
LITERAL_RE = re.compile(r"^(\d+)'(s?)([bodh])([0-9a-fA-F_]+)$")


class PlanError(Exception):
    pass


def read_modules(path):
    """Module name to its lines, in the order of the file."""
    modules = {}
    name = None
    lines = []
    with open(path) as netlist:
        for line in netlist:
            if name is None:
                match = MODULE_RE.match(line)
                if match:
                    name = match.group(1)
                    lines = [line]
                continue
            lines.append(line)
            if line.startswith("endmodule"):
                if name in modules:
                    raise PlanError(f"module {name} is defined twice in {path}")
                modules[name] = lines
                name = None
    if name is not None:
        raise PlanError(f"module {name} has no endmodule in {path}")
    return modules


def instances(lines, types):
    """Instance name to module type, for instances of the given types."""
    found = {}
    for line in lines:
        match = INSTANCE_RE.match(line)
        if match and match.group(1) in types:
            found[match.group(3)] = (match.group(1), match.group(2))
    return found


def literal(text):
    """A parameter value of the elaboration as a value for -G."""
    text = text.strip()
    match = LITERAL_RE.match(text)
    if not match:
        if re.fullmatch(r"-?\d+", text):
            return text
        raise PlanError(f"cannot read the parameter value {text}")
    width, signed, base, digits = match.groups()
    value = int(digits.replace("_", ""), {"b": 2, "o": 8, "d": 10, "h": 16}[base])
    width = int(width)
    if signed and value >> (width - 1):
        value -= 1 << width
    return str(value)


def parameters(header):
    if not header:
        return []
    body = header.strip()[2:-1]
    return [f"{name}={literal(value)}" for name, value in PARAM_RE.findall(body)]


def elaborate(args, path, module, params):
    """Kept instances of one module, by name, with their source module and parameters."""
    boxes = [name for name in args.keep if name != module]
    out = os.path.join(args.work, "elab", file_name(path))
    command = [args.synth, "elab", "--top", module]
    for param in params:
        command += ["-G", param]
    for library in args.lib:
        command += ["--lib", library]
    for box in boxes + args.blackbox:
        command += ["--blackbox", box]
    command += ["-f", args.filelist, "-o", out]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        sys.stderr.write(result.stdout)
        raise PlanError(f"elaboration of {module} failed with exit {result.returncode}")
    with open(out) as text:
        found = instances(text.readlines(), set(boxes))
    return {name: (source, parameters(header)) for name, (source, header) in found.items()}


def file_name(path):
    return re.sub(r"[^\w.-]", "_", path) + ".v"


def plan(args):
    modules = read_modules(args.netlist)
    if args.top not in modules:
        raise PlanError(f"the netlist has no module {args.top}")
    os.makedirs(os.path.join(args.work, "elab"), exist_ok=True)
    os.makedirs(os.path.join(args.work, "netlist"), exist_ok=True)

    # WALK THE KEPT HIERARCHY
    proofs = []
    reached = set()
    pending = [(args.top, args.top, args.top, list(args.params))]
    while pending:
        path, net_module, source, params = pending.pop(0)

        # A module built alike in several places is proved once.
        if (net_module, source, params) in [(proof[2], proof[1], proof[3].split()) for proof in proofs]:
            continue
        reached.add(net_module)
        lines = modules[net_module]
        net_children = instances(lines, set(modules))
        source_children = elaborate(args, path, source, params) if net_children else {}
        if set(net_children) != set(source_children):
            raise PlanError(
                f"{path}: kept instances of the netlist {sorted(net_children)} "
                f"differ from those of the RTL {sorted(source_children)}")

        # One black box per source module, so one parameter set each.
        renames = {}
        box_params = {}
        for name, (child_net, _) in sorted(net_children.items()):
            child_source, child_params = source_children[name]
            if box_params.setdefault(child_source, child_params) != child_params:
                raise PlanError(
                    f"{path}: {child_source} has two parameter sets here, "
                    f"which the reference names apart")
            renames[child_net] = child_source
            plain = name[1:] if name.startswith("\\") else name
            child_path = plain if path == args.top else f"{path}/{plain}"
            pending.append((child_path, child_net, child_source, child_params))

        # CANDIDATE TEXT
        with open(os.path.join(args.work, "netlist", file_name(path)), "w") as out:
            for line in lines:
                match = INSTANCE_RE.match(line)
                if match and match.group(1) in renames:
                    line = line.replace(match.group(1), renames[match.group(1)], 1)
                out.write(line)
        proofs.append((path, source, net_module, " ".join(params), os.path.join("netlist", file_name(path))))

    # COVERAGE
    proved = {proof[1] for proof in proofs}
    missing = [name for name in args.keep if name not in proved]
    if missing:
        raise PlanError(f"the netlist keeps no border of {' '.join(missing)}")
    unproved = [name for name in args.units if name not in proved]
    if unproved:
        raise PlanError(
            f"no proof of its own for {' '.join(unproved)}: keep the border of each, "
            f"or its logic falls into the proof of its parent")
    unreached = sorted(set(modules) - reached)
    if unreached:
        raise PlanError(f"modules of the netlist outside the kept hierarchy: {' '.join(unreached)}")

    # A dash stands for no parameters, so that no field of a line is empty.
    with open(os.path.join(args.work, "plan.tsv"), "w") as out:
        for path, source, net_module, params, file in proofs:
            out.write("\t".join((path, source, net_module, params or "-", file)) + "\n")
    for proof in proofs:
        print(f"{proof[0]}: {proof[1]} ({proof[3] or 'defaults'}) as {proof[2]}")


def main():
    parser = argparse.ArgumentParser(
        description="Lists the proofs of a netlist whose module borders were kept: one for each "
        "kept module and parameter set, against the RTL, with the kept modules below it as black boxes. "
        "Every module of --units must have a proof of its own.")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--params", nargs="*", default=[])
    parser.add_argument("--keep", nargs="+", required=True)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--lib", nargs="*", default=[])
    parser.add_argument("--blackbox", nargs="*", default=[])
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--synth", default="gatesyn")
    args = parser.parse_args()
    try:
        plan(args)
    except PlanError as error:
        print(f"equiv_plan: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
