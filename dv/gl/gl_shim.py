#!/usr/bin/env python3
# =============================================================================
# gl_shim.py : unit netlist behind the unit's own ports
# =============================================================================

import argparse
import os
import re
import sys

IDENT = r"[A-Za-z_][A-Za-z0-9_$]*"


class ShimError(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise ShimError(f"no file {path}")
    with open(path, errors="replace") as handle:
        return handle.read()


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


# -----------------------------------------------------------------------------
# Unit header
# -----------------------------------------------------------------------------
def unit_header(path, unit):
    lines = read_text(path).splitlines()
    start = next((index for index, line in enumerate(lines)
                  if re.match(rf"^module\s+{unit}\b", line)), None)
    if start is None:
        raise ShimError(f"no module {unit} in {path}")
    end = next((index for index in range(start, len(lines))
                if re.match(r"^\s*\);", lines[index])), None)
    if end is None:
        raise ShimError(f"no end of the port list of {unit} in {path}")

    header = lines[start:end + 1]
    ports = {}
    for line in header[1:-1]:
        body = line.split("//")[0].strip().rstrip(",")
        if not body or body == "(" or body.startswith("import "):
            continue
        interface = re.match(rf"^(sf_\w+_if)\.(\w+)\s+({IDENT})$", body)
        plain = re.match(rf"^(input|output)\s+.*?({IDENT})$", body)
        if interface:
            ports[interface.group(3)] = "interface"
        elif plain:
            ports[plain.group(2)] = plain.group(1)
        else:
            raise ShimError(f"unparsed port line of {unit} in {path}: {line.strip()}")
    if not ports:
        raise ShimError(f"no ports of {unit} in {path}")
    return header, ports


# -----------------------------------------------------------------------------
# Synthesis wrapper
# -----------------------------------------------------------------------------
def wrapper_links(path, wrapper, unit):
    text = strip_comments(read_text(path))
    match = re.search(rf"^module\s+{wrapper}\b.*?\((.*?)\n\s*\);(.*?)^endmodule", text, re.M | re.S)
    if not match:
        raise ShimError(f"no module {wrapper} in {path}")
    port_text, body = match.groups()

    flat = []
    for line in port_text.splitlines():
        line = line.strip().rstrip(",")
        if not line or line.startswith("import ") or line == "(":
            continue
        port = re.match(rf"^(input|output)\s+.*?({IDENT})$", line)
        if not port:
            raise ShimError(f"unparsed port line of {wrapper} in {path}: {line}")
        flat.append(port.group(2))

    interfaces = {}
    links = {}
    instance = None
    statements = [statement.strip() for statement in body.split(";") if statement.strip()]
    for statement in statements:
        statement = " ".join(statement.split())
        declared = re.match(rf"^(sf_\w+_if) ({IDENT}) \(\s*\)$", statement)
        assign = re.match(rf"^assign ({IDENT}(?:\.{IDENT})?) = ({IDENT}(?:\.{IDENT})?)$", statement)
        unit_instance = re.match(rf"^{unit} ({IDENT}) \((.*)\)$", statement)
        if declared:
            interfaces[declared.group(2)] = declared.group(1)
        elif assign:
            left, right = assign.groups()
            flat_side, member = (left, right) if "." not in left else (right, left)
            if "." in flat_side or "." not in member:
                raise ShimError(f"assign in {path} does not join a flat port to an interface: {statement}")
            links[flat_side] = member
        elif unit_instance:
            instance = unit_instance.group(2)
        else:
            raise ShimError(f"unparsed statement in {path}: {statement}")
    if instance is None:
        raise ShimError(f"no instance of {unit} in {path}")

    # Interfaces to the unit's ports
    bound = {}
    for port, expression in re.findall(rf"\.({IDENT})\s*\(\s*([^()]*?)\s*\)", instance):
        target = re.match(rf"^({IDENT})\.({IDENT})$", expression)
        if target and target.group(1) in interfaces:
            bound[target.group(1)] = port
        elif re.fullmatch(IDENT, expression) and expression in flat:
            if expression != port:
                raise ShimError(f"{unit} port {port} is wired to flat port {expression} in {path}")
            links[expression] = port
        else:
            raise ShimError(f"unparsed connection of {unit} in {path}: .{port}({expression})")

    for name, member in list(links.items()):
        if "." in member:
            local, signal = member.split(".", 1)
            if local not in bound:
                raise ShimError(f"interface {local} of {path} is not a port of {unit}")
            links[name] = f"{bound[local]}.{signal}"
    return flat, links


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------
def netlist_modules(text):
    names = re.findall(r"^module\s+(\\\S+|" + IDENT + r")\s*\(", text, re.M)
    return {name.lstrip("\\") for name in names}


def netlist_ports(text, top):
    match = re.search(rf"^module\s+{re.escape(top)}\s*\((.*?)\);", text, re.M | re.S)
    if not match:
        raise ShimError(f"no module {top} in the netlist")
    return [name.strip() for name in match.group(1).split(",") if name.strip()]


def netlist_cells(text):
    keywords = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign"}
    cells = set()
    for kind in re.findall(r"^\s+(\\\S+|" + IDENT + r")\s+(?:\\\S+|" + IDENT + r")\s*\(", text, re.M):
        if kind not in keywords:
            cells.add(kind.lstrip("\\"))
    return cells


def cell_models(paths):
    models = set()
    for path in paths:
        models |= set(re.findall(rf"^\s*module\s+({IDENT})", read_text(path), re.M))
    return models


# -----------------------------------------------------------------------------
# Checkers bound to the unit
# -----------------------------------------------------------------------------
# A checker that reads the unit's internal signals has nothing to connect to
# in a netlist, so it is left out. One that reads only the ports still runs.
def split_binds(paths, unit, ports):
    kept, dropped = [], []
    for path in paths:
        text = strip_comments(read_text(path))
        binds = re.findall(rf"\bbind\s+({IDENT})\s+({IDENT})\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?"
                           rf"\s*({IDENT})\s*\((.*?)\)\s*;", text, re.S)
        internal = set()
        for target, _, _, connections in binds:
            if target != unit:
                continue
            for expression in re.findall(r"\.\w+\s*\((.*?)\)\s*(?:,|$)", connections, re.S):
                for name in re.findall(rf"(?<![.\w$'])({IDENT})", expression):
                    if name not in ports:
                        internal.add(name)
        if internal:
            dropped.append((path, sorted(internal)))
        else:
            kept.append(path)
    return kept, dropped


# -----------------------------------------------------------------------------
# Shim
# -----------------------------------------------------------------------------
def shim_text(unit, wrapper_path, header, top, order, links):
    width = max(len(name) for name in order)
    connections = [f"    .{name:<{width}} ({links[name]})" for name in order]
    lines = [
        "// " + "=" * 77,
        f"// {unit}.sv : {unit} netlist behind its own ports",
        "// " + "=" * 77,
        f"// Generated by dv/gl/gl_shim.py from {wrapper_path} and the RTL port",
        "// list, do not edit.",
        "",
        *header,
        "",
        f"  {top} u_netlist (",
        ",\n".join(connections),
        "  );",
        "",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--wrapper", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cells", nargs="*", default=[])
    parser.add_argument("--binds", nargs="*", default=[])
    parser.add_argument("--out", required=True)
    parser.add_argument("--binds-out", required=True)
    args = parser.parse_args()

    try:
        header, ports = unit_header(args.rtl, args.unit)
        flat, links = wrapper_links(args.wrapper, args.top, args.unit)

        missing = [name for name in flat if name not in links]
        if missing:
            raise ShimError(f"flat ports of {args.wrapper} joined to nothing: {' '.join(missing)}")
        reached = {links[name].split(".")[0] for name in flat}
        unreached = [port for port in ports if port not in reached]
        if unreached:
            raise ShimError(f"ports of {args.unit} not reached from {args.wrapper}: {' '.join(unreached)}")

        # Netlist against the wrapper and the cell models
        netlist = read_text(args.netlist)
        order = netlist_ports(netlist, args.top)
        if sorted(order) != sorted(flat):
            extra = sorted(set(order) ^ set(flat))
            raise ShimError(f"netlist ports of {args.top} differ from {args.wrapper}: {' '.join(extra)}")
        if not args.cells:
            raise ShimError("no cell model files")
        undefined = sorted(netlist_cells(netlist) - netlist_modules(netlist) - cell_models(args.cells))
        if undefined:
            raise ShimError(f"cells of the netlist without a model: {' '.join(undefined)}")

        kept, dropped = split_binds(args.binds, args.unit, ports)
    except ShimError as error:
        print(f"gl_shim: {error}", file=sys.stderr)
        return 1

    with open(args.out, "w") as handle:
        handle.write(shim_text(args.unit, args.wrapper, header, args.top, order, links))
    with open(args.binds_out, "w") as handle:
        handle.write("".join(f"{path}\n" for path in kept))
    print(f"gl_shim: {args.unit} shim with {len(order)} netlist ports, "
          f"{len(netlist_cells(netlist))} cell types")
    for path, names in dropped:
        print(f"gl_shim: {path} left out, it reads internal signals of {args.unit}: {' '.join(names)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
