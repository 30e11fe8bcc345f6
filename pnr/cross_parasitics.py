#!/usr/bin/env python3
# =============================================================================
# cross_parasitics.py : unit parasitics joined across the block's nets
# =============================================================================

import argparse
import collections
import pathlib
import re
import sys

# -----------------------------------------------------------------------------
# Names
# -----------------------------------------------------------------------------
DIVIDER = "/"


def spef_escape(text):
    """Every character that is not a letter, digit or underscore escaped."""
    return "".join(char if char.isalnum() or char == "_" else "\\" + char for char in text)


def spef_net(name):
    """A net or port of the top: its bus subscript stays as it is."""
    match = re.fullmatch(r"(.*?)(\[\d+\])?", name)
    return spef_escape(match.group(1)) + (match.group(2) or "")


def spef_instance(name):
    """An instance of the top: a flat name, whose brackets are no subscript."""
    return spef_escape(name)


# -----------------------------------------------------------------------------
# Unit files
# -----------------------------------------------------------------------------
class Fragment:
    """The network of one port net of a unit, in the unit's own names."""

    def __init__(self, name):
        self.name = name
        self.ports = []
        self.pins = []
        self.caps = []
        self.resistors = []


def resolve(token, names):
    """A SPEF reference with its name map entry put in."""
    if not token.startswith("*"):
        return token
    head, colon, tail = token.partition(":")
    return names.get(head, head) + colon + tail


def split_unit(spef_path, out_path):
    """Copies the file without its port nets and returns those nets, by port."""
    names = {}
    fragments = {}
    net_lines = []
    kept = 0
    dropped = 0
    with open(spef_path) as source, open(out_path, "w") as out:
        in_net = False
        for line in source:
            if not in_net:
                if line.startswith("*D_NET"):
                    in_net = True
                    net_lines = [line]
                    continue
                fields = line.split()
                if len(fields) == 2 and fields[0][:1] == "*" and fields[0][1:].isdigit():
                    names[fields[0]] = fields[1]
                out.write(line)
                continue
            net_lines.append(line)
            if not line.startswith("*END"):
                continue
            in_net = False
            if not any(text.startswith("*P ") for text in net_lines):
                out.writelines(net_lines)
                kept += 1
                continue
            dropped += 1
            fragment = parse_net(net_lines, names)
            for port in fragment.ports:
                if port in fragments:
                    raise SystemExit(f"cross_parasitics: {spef_path}: port {port} in two nets")
                fragments[port] = fragment
    return fragments, kept, dropped


def parse_net(lines, names):
    fragment = Fragment(resolve(lines[0].split()[1], names))
    section = None
    for line in lines[1:]:
        fields = line.split()
        if not fields:
            continue
        if fields[0] in ("*CONN", "*CAP", "*RES", "*INDUC", "*END"):
            section = fields[0]
            continue
        if section == "*CONN":
            if fields[0] == "*P":
                fragment.ports.append(resolve(fields[1], names))
            elif fields[0] == "*I":
                fragment.pins.append((resolve(fields[1], names), fields[2], fields[3:]))
        elif section == "*CAP":
            nodes = [resolve(field, names) for field in fields[1:-1]]
            fragment.caps.append((nodes, float(fields[-1])))
        elif section == "*RES":
            fragment.resistors.append((resolve(fields[1], names), resolve(fields[2], names),
                                       float(fields[3])))
    return fragment


# -----------------------------------------------------------------------------
# Nets of the top
# -----------------------------------------------------------------------------
def read_connections(path):
    """Unit instances with their files, and every net of the top with what it
    meets: unit ports, ports of the block and pins of the top's own cells."""
    instances = {}
    nets = collections.OrderedDict()
    net = None
    with open(path) as source:
        for line in source:
            fields = line.rstrip("\n").split("\t")
            kind = fields[0]
            if kind == "instance":
                instances[fields[1]] = fields[2]
            elif kind == "net":
                net = fields[1]
                nets[net] = []
            elif kind in ("unit", "port", "cell"):
                nets[net].append(tuple(fields))
            elif kind:
                raise SystemExit(f"cross_parasitics: {path}: unknown line {line.strip()}")
    return instances, nets


class Joined:
    """Nets of the top that one unit net joins (a port wired straight to
    another port inside a unit), kept as one network."""

    def __init__(self, nets):
        self.parent = {net: net for net in nets}

    def find(self, net):
        while self.parent[net] != net:
            self.parent[net] = self.parent[self.parent[net]]
            net = self.parent[net]
        return net

    def union(self, first, second):
        first, second = self.find(first), self.find(second)
        if first != second:
            self.parent[second] = first


def write_net(out, base, terminals, units):
    """One network of the top: the ports of every unit fragment meet at the
    first terminal of the top on the net (a port of the block or a pin of
    the top's own cell), else at a node of their own."""
    conn = []
    caps = collections.OrderedDict()
    resistors = []
    joint = f"{base}:1"
    for index, item in enumerate(terminals):
        if item[0] == "port":
            node = spef_net(item[1])
            conn.append(f"*P {node} {'I' if item[2] == 'input' else 'O'}")
        else:
            instance, pin = item[1].rsplit(DIVIDER, 1)
            node = f"{spef_instance(instance)}:{spef_escape(pin)}"
            conn.append(f"*I {node} {'O' if item[2] == 'output' else 'I'} *D {item[3]}")
        if index == 0:
            joint = node
        else:
            # The top's wiring has no parasitics, so a second terminal is
            # joined by a resistor too small to count
            resistors.append((joint, node, 0.001))
        caps.setdefault(node, 0.0)
    caps.setdefault(joint, 0.0)

    next_node = 2
    couplings = 0
    for prefix, fragment in units:
        nodes = {}

        def node_of(token):
            nonlocal next_node
            if token in fragment.ports:
                return joint
            if token not in nodes:
                if token.rsplit(":", 1)[0] == fragment.name:
                    nodes[token] = f"{base}:{next_node}"
                    next_node += 1
                else:
                    nodes[token] = prefix + token
            return nodes[token]

        own = {pin for pin, _, _ in fragment.pins}
        for pin, direction, rest in fragment.pins:
            conn.append(" ".join(["*I", node_of(pin), direction] + rest))
        for names, value in fragment.caps:
            # A coupling is timed as capacitance to ground on this net's
            # node, as the unit runs time it
            mine = [name for name in names if name in fragment.ports or name in own
                    or name.rsplit(":", 1)[0] == fragment.name]
            if not mine:
                raise SystemExit(f"cross_parasitics: a capacitance of {fragment.name} "
                                 f"under {prefix} names no node of that net")
            node = node_of(mine[0])
            caps[node] = caps.get(node, 0.0) + value
            couplings += len(names) > 1
        for first, second, value in fragment.resistors:
            resistors.append((node_of(first), node_of(second), value))

    out.write(f"*D_NET {base} {sum(caps.values()):.6g}\n*CONN\n")
    out.writelines(line + "\n" for line in conn)
    out.write("*CAP\n")
    for index, (node, value) in enumerate(caps.items(), 1):
        out.write(f"{index} {node} {value:.6g}\n")
    out.write("*RES\n")
    for index, (first, second, value) in enumerate(resistors, 1):
        out.write(f"{index} {first} {second} {value:.6g}\n")
    out.write("*END\n\n")
    return couplings


def write_top(out, nets, instances, fragments):
    counts = collections.Counter()
    missing = []

    # Unit fragments on each net; a fragment with two ports joins two nets
    joined = Joined(nets)
    owner = {}
    for net, items in nets.items():
        for item in items:
            if item[0] != "unit":
                continue
            _, instance, port = item
            fragment = fragments[instances[instance]].get(port)
            if fragment is None:
                missing.append(f"{instance}/{port}")
                continue
            key = (instance, id(fragment))
            if key in owner:
                joined.union(owner[key], net)
            else:
                owner[key] = net
    groups = collections.OrderedDict()
    for net in nets:
        groups.setdefault(joined.find(net), []).append(net)

    for name, members in groups.items():
        terminals = []
        units = []
        seen = set()
        for net in members:
            for item in nets[net]:
                if item[0] != "unit":
                    terminals.append(item)
                    continue
                _, instance, port = item
                fragment = fragments[instances[instance]].get(port)
                if fragment is not None and (instance, id(fragment)) not in seen:
                    seen.add((instance, id(fragment)))
                    units.append((spef_instance(instance) + DIVIDER, fragment))
        if not units:
            counts["top_nets_without_unit_wire"] += 1
            continue
        counts["couplings_grounded"] += write_net(out, spef_net(name), terminals, units)
        counts["top_nets"] += 1
        counts["unit_port_nets"] += len(units)
        if len(members) > 1:
            counts["top_nets_joined_inside_a_unit"] += len(members)

    # A port net of a unit on no net of the top keeps its own network
    for instance, spef in instances.items():
        prefix = spef_instance(instance) + DIVIDER
        for fragment in {id(item): item for item in fragments[spef].values()}.values():
            if (instance, id(fragment)) in owner:
                continue
            counts["couplings_grounded"] += write_net(out, prefix + fragment.name, [],
                                                      [(prefix, fragment)])
            counts["unit_port_nets_off_the_top"] += 1
    return counts, missing


def header(design):
    return "\n".join([
        '*SPEF "ieee 1481-1999"',
        f'*DESIGN "{design}"',
        '*DATE ""',
        '*VENDOR ""',
        '*PROGRAM "cross_parasitics.py"',
        '*VERSION ""',
        '*DESIGN_FLOW "NAME_SCOPE LOCAL" "PIN_CAP NONE"',
        "*DIVIDER /",
        "*DELIMITER :",
        "*BUS_DELIMITER []",
        "*T_UNIT 1 NS",
        "*C_UNIT 1 PF",
        "*R_UNIT 1 OHM",
        "*L_UNIT 1 HENRY",
        "", ""])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--connections", required=True,
                        help="unit instances and nets of the top, as cross_timing.tcl lists them")
    parser.add_argument("--design", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    out_dir = pathlib.Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    instances, nets = read_connections(args.connections)

    # One copy of each unit file, for every instance of that unit
    fragments = {}
    copies = {}
    for spef in sorted(set(instances.values())):
        copy = out_dir / f"unit{len(copies)}_{pathlib.Path(spef).parent.parent.name}.spef"
        fragments[spef], kept, dropped = split_unit(spef, copy)
        copies[spef] = copy
        print(f"cross_parasitics: {spef}: {kept} inner nets kept, {dropped} port nets taken out")

    top = out_dir / "top.spef"
    with open(top, "w") as out:
        out.write(header(args.design))
        counts, missing = write_top(out, nets, instances, fragments)

    with open(out_dir / "parasitics.tcl", "w") as out:
        out.write("# Generated by pnr/cross_parasitics.py; do not edit\n")
        out.write("set UNIT_SPEF_COPIES {\n")
        for instance, spef in instances.items():
            out.write(f"  {{{instance}}} {{{copies[spef].resolve()}}}\n")
        out.write("}\n")
        out.write(f"set TOP_SPEF {{{top.resolve()}}}\n")

    for key in sorted(counts):
        print(f"cross_parasitics: {key} {counts[key]}")
    print(f"cross_parasitics: unit_ports_without_net {len(missing)}")
    for name in missing[:20]:
        print(f"cross_parasitics: no port net in the unit's file for {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
