#!/usr/bin/env python3
# =============================================================================
# port_budget.py : unit ports that sit next to flip-flops
# =============================================================================

import argparse
import json
import pathlib
import re
import sys

REGISTERS = {"$dff", "$adff", "$sdff", "$dffe", "$adffe", "$sdffe", "$sdffce", "$aldff"}

# The inverter behind a flip-flop that keeps only QN counts as part of the
# register, as the constraints' clock-to-q allows for it.
INVERTERS = {"$not", "$_NOT_"}

# A load must be the bare data pin of a register without enable or synchronous
# reset, because synthesis puts a gate in front of the others.
PLAIN_LOADS = {("$dff", "D"), ("$adff", "D")}


class Netlist:
    def __init__(self, path, top):
        modules = json.loads(pathlib.Path(path).read_text())["modules"]
        if top not in modules:
            raise SystemExit(f"port_budget: no module {top} in {path}")
        self.module = modules[top]
        self.drivers = {}
        self.readers = {}
        for name, port in self.module["ports"].items():
            for index, bit in enumerate(port["bits"]):
                if port["direction"] == "input":
                    self.drivers[bit] = ("port", name, None, index)
                else:
                    self.readers.setdefault(bit, []).append(("port", name, None, index))
        for name, cell in self.module["cells"].items():
            directions = cell.get("port_directions", {})
            for pin, bits in cell["connections"].items():
                if pin not in directions:
                    raise SystemExit(f"port_budget: {path}: cell {name} pin {pin} has no direction")
                for index, bit in enumerate(bits):
                    if isinstance(bit, str):
                        continue
                    entry = ("cell", name, pin, index)
                    if directions[pin] == "output":
                        self.drivers[bit] = entry
                    else:
                        self.readers.setdefault(bit, []).append(entry)
        # Register names before port names, for the report
        self.names = {}
        ports = self.module["ports"]
        for name, net in sorted(self.module["netnames"].items(),
                                key=lambda item: (item[0] in ports, len(item[0]))):
            if name.startswith("$"):
                continue
            for index, bit in enumerate(net["bits"]):
                if not isinstance(bit, str):
                    self.names.setdefault(bit, f"{name}[{index}]" if len(net["bits"]) > 1 else name)

    def cell_type(self, name):
        return self.module["cells"][name]["type"]

    def ports(self):
        return {name: (port["direction"], len(port["bits"]))
                for name, port in self.module["ports"].items()}

    def port_bit(self, name, index):
        return self.module["ports"][name]["bits"][index]


def parse_value(text):
    match = re.fullmatch(r"(?:\d*)'[sS]?([bdhBDH])([0-9a-fA-F_]+)", text.strip())
    if match:
        base = {"b": 2, "d": 10, "h": 16}[match.group(1).lower()]
        return int(match.group(2).replace("_", ""), base)
    return int(text.strip())


def box_parameters(boxes_path):
    variants = {}
    for line in pathlib.Path(boxes_path).read_text().splitlines():
        match = re.match(r"\s*//\s*(\S+):\s*(\S+)\s*#\((.*)\)\s*$", line)
        if match:
            values = {name: parse_value(value)
                      for name, value in re.findall(r"\.(\w+)\(([^()]*)\)", match.group(3))}
            variants[match.group(1)] = (match.group(2), values)
    return variants


def unit_instances(top, unit, module, fixed, variants):
    found = []
    for name, cell in top.module["cells"].items():
        kind = cell["type"]
        if kind == module and not fixed:
            found.append(name)
        elif kind in variants and variants[kind][0] == module:
            if all(variants[kind][1].get(key) == value for key, value in fixed.items()):
                found.append(name)
    if not found:
        raise SystemExit(f"port_budget: unit {unit}: no instance of {module} {fixed} in the top")
    return sorted(found)


class Budget:
    def __init__(self, top, units):
        self.top = top
        self.units = units
        self.by_instance = {}
        for unit, (netlist, instances) in units.items():
            for instance in instances:
                self.by_instance[instance] = netlist

    @staticmethod
    def register_output(netlist, bit):
        """Name of the flip-flop whose Q drives the bit, directly or through
        one inverter, with a leading ~ for the inverter, else None."""
        driver = netlist.drivers.get(bit)
        if driver is None or driver[0] == "port":
            return None
        _, cell, pin, index = driver
        kind = netlist.cell_type(cell)
        if kind in REGISTERS and pin == "Q":
            return netlist.names.get(bit, cell)
        if kind not in INVERTERS or pin != "Y":
            return None
        inputs = netlist.module["cells"][cell]["connections"]["A"]
        if index >= len(inputs) or isinstance(inputs[index], str):
            return None
        behind = netlist.drivers.get(inputs[index])
        if behind is None or behind[0] == "port":
            return None
        _, register, register_pin, _ = behind
        if netlist.cell_type(register) in REGISTERS and register_pin == "Q":
            return "~" + netlist.names.get(inputs[index], register)
        return None

    def source(self, bit):
        """Flip-flop behind a net of the top with wires alone, or one inverter
        right behind the flip-flop, between, else None."""
        driver = self.top.drivers.get(bit)
        if driver is None or driver[0] == "port":
            return None
        _, name, pin, index = driver
        inner = self.by_instance.get(name)
        if inner is None:
            return self.register_output(self.top, bit)
        found = self.register_output(inner, inner.port_bit(pin, index))
        if found is None:
            return None
        inverted = found.startswith("~")
        return ("~" if inverted else "") + f"{name}.{found.lstrip('~')}"

    def sinks(self, bit, own):
        """Flip-flops that read a net of the top with wires alone between, or
        None if anything else reads it. Pins of the unit itself are left out."""
        found = []
        for kind, name, pin, index in self.top.readers.get(bit, []):
            if kind == "port":
                return None
            if name == own:
                continue
            cell_type = self.top.cell_type(name)
            if (cell_type, pin) in PLAIN_LOADS:
                found.append(self.top.names.get(bit, name))
                continue
            inner = self.by_instance.get(name)
            if inner is None:
                return None
            inner_bit = inner.port_bit(pin, index)
            readers = inner.readers.get(inner_bit, [])
            if not readers:
                continue
            for inner_kind, cell, cell_pin, _ in readers:
                if inner_kind == "port" or (inner.cell_type(cell), cell_pin) not in PLAIN_LOADS:
                    return None
            found.append(f"{name}.{pin}[{index}]")
        return found or None


def write_unit(out_dir, unit, netlist, relaxed_in, relaxed_out):
    def names(relaxed, direction):
        listed = []
        for port, (port_direction, width) in sorted(netlist.ports().items()):
            if port_direction != direction:
                continue
            indexes = sorted(relaxed.get(port, {}))
            if not indexes:
                continue
            if width == 1:
                listed.append(port)
            elif len(indexes) == width:
                listed.append(f"{port}[*]")
            else:
                listed.extend(f"{port}[{index}]" for index in indexes)
        return listed

    ports = netlist.ports().values()
    counts = (f"inputs {sum(map(len, relaxed_in.values()))} of "
              f"{sum(w for d, w in ports if d == 'input')} bits, outputs "
              f"{sum(map(len, relaxed_out.values()))} of "
              f"{sum(w for d, w in ports if d == 'output')} bits")
    lines = [
        "# Generated by pnr/port_budget.py; do not edit",
        f"# next to flip-flops: {counts}",
        "set REG_IN  {" + " ".join(names(relaxed_in, "input")) + "}",
        "set REG_OUT {" + " ".join(names(relaxed_out, "output")) + "}",
    ]
    (out_dir / f"{unit}.tcl").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True, help="JSON of the top with the units as boxes")
    parser.add_argument("--boxes", required=True, help="box list written beside the top")
    parser.add_argument("--top-name", default="gbk_top")
    parser.add_argument("--out", required=True)
    parser.add_argument("units", nargs="+",
                        help="unit=module:json[:NAME=VALUE,...] for each unit laid out")
    args = parser.parse_args()

    out_dir = pathlib.Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    top = Netlist(args.top, args.top_name)
    variants = box_parameters(args.boxes)

    units = {}
    for spec in args.units:
        unit, rest = spec.split("=", 1)
        module, path, *fixed_text = rest.split(":")
        fixed = {}
        for item in ",".join(fixed_text).split(","):
            if item:
                key, value = item.split("=", 1)
                fixed[key] = parse_value(value)
        netlist = Netlist(path, module)
        instances = unit_instances(top, unit, module, fixed, variants)
        for instance in instances:
            cell = top.module["cells"][instance]
            for port, (direction, width) in netlist.ports().items():
                bits = cell["connections"].get(port)
                if not bits and direction == "output":
                    continue
                if bits is None or len(bits) != width or cell["port_directions"][port] != direction:
                    raise SystemExit(f"port_budget: unit {unit}: port {port} of {instance} "
                                     f"does not match the unit's own build")
        units[unit] = (netlist, instances)

    # One unit for every box of the top
    owners = {}
    for unit, (_, instances) in units.items():
        for instance in instances:
            owners.setdefault(instance, []).append(unit)
    for name, cell in sorted(top.module["cells"].items()):
        if cell["type"].startswith("$"):
            continue
        claimed = owners.get(name, [])
        if len(claimed) != 1:
            raise SystemExit(f"port_budget: box {name} ({cell['type']}) belongs to "
                             f"{len(claimed)} units: {' '.join(claimed) or 'none'}")

    budget = Budget(top, units)
    report = []
    for unit, (netlist, instances) in units.items():
        relaxed_in = {}
        relaxed_out = {}
        evidence = {}
        inverted = 0
        for port, (direction, width) in netlist.ports().items():
            for index in range(width):
                proofs = []
                for instance in instances:
                    bits = top.module["cells"][instance]["connections"].get(port)
                    bit = bits[index] if bits else "x"
                    if isinstance(bit, str):
                        proofs = None
                        break
                    proof = budget.source(bit) if direction == "input" else budget.sinks(bit, instance)
                    if proof is None:
                        proofs = None
                        break
                    proofs.append(proof)
                if proofs:
                    target = relaxed_in if direction == "input" else relaxed_out
                    target.setdefault(port, set()).add(index)
                    evidence.setdefault(port, proofs[0])
                    if direction == "input" and any(proof.startswith("~") for proof in proofs):
                        inverted += 1
        write_unit(out_dir, unit, netlist, relaxed_in, relaxed_out)

        report.append(f"unit {unit}: {', '.join(instances)}")
        for port, (direction, width) in sorted(netlist.ports().items()):
            table = relaxed_in if direction == "input" else relaxed_out
            count = len(table.get(port, ()))
            if count == 0:
                continue
            example = evidence[port]
            if isinstance(example, list):
                example = example[0] + (f" and {len(example) - 1} more" if len(example) > 1 else "")
            report.append(f"  {direction:6} {port:24} {count:5} of {width:5} bits next to flip-flops"
                          f" (bit {min(table[port])}: {example})")
        inputs = sum(w for d, w in netlist.ports().values() if d == "input")
        outputs = sum(w for d, w in netlist.ports().values() if d == "output")
        report.append(f"  total: {sum(map(len, relaxed_in.values()))} of {inputs} input bits "
                      f"({inverted} through an inverter), "
                      f"{sum(map(len, relaxed_out.values()))} of {outputs} output bits")
    (out_dir / "report.txt").write_text("\n".join(report) + "\n")
    sys.stdout.write("\n".join(report) + "\n")


if __name__ == "__main__":
    main()
