#!/usr/bin/env python3
"""Census of the triple-redundant registers in a flat gate-level netlist."""

import argparse
import json
import re
import sys
from collections import defaultdict

COPIES = 3
WRAPPER = "gld_tmr_reg"
RESET_SYNC = "gld_reset_sync"
RESET_STAGES = ("first_stage", "second_stage")

COPY_NAME = re.compile(r"^(?P<wrapper>.+)\.copies\[(?P<copy>\d+)\](?P<bit>.*)$")
STAGE_NAME = re.compile(r"^(?P<wrapper>.+)\.(?P<stage>first_stage|second_stage)\[(?P<copy>\d+)\]$")
STATEMENT = re.compile(r"^\s*(?P<master>[A-Za-z_]\w*)\s+(?P<name>\\\S+|[A-Za-z_]\w*)\s*\((?P<pins>.*)\)\s*$",
                       re.S)
PIN = re.compile(r"\.(?P<pin>\w+)\s*\(\s*(?P<net>\\\S+\s|[^()]*?)\s*\)")
LITERAL = re.compile(r"^\d*'[bBhHdD][0-9a-fA-FxXzZ_]+$")


class CensusError(Exception):
    pass


def plain(name):
    name = name.strip()
    return name[1:] if name.startswith("\\") else name


# Elaboration listing

def rtl_wrappers(listing_path):
    with open(listing_path) as handle:
        listing = json.load(handle)
    if "design" not in listing:
        raise CensusError(f"{listing_path}: no design in the elaboration listing")

    bodies = {}

    def collect(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody" and "addr" in node:
                bodies[node["addr"]] = node
            for value in node.values():
                collect(value)
        elif isinstance(node, list):
            for value in node:
                collect(value)

    collect(listing["design"])

    # Shared bodies are listed once and named by address elsewhere
    def body_of(instance):
        body = instance.get("body")
        if isinstance(body, dict):
            return body
        if isinstance(body, str):
            address = int(body.split()[0])
            if address in bodies:
                return bodies[address]
        raise CensusError(f"instance {instance.get('name')}: body {body!r} not in the listing")

    wrappers = {}

    def join(path, name):
        return f"{path}.{name}" if path and name else path or name

    def walk(members, path):
        for member in members:
            kind = member.get("kind")
            if kind == "Instance":
                body = body_of(member)
                here = join(path, member["name"])
                if body.get("name") == WRAPPER:
                    width = [m for m in body.get("members", [])
                             if m.get("kind") == "Parameter" and m.get("name") == "Width"]
                    if len(width) != 1 or "value" not in width[0]:
                        raise CensusError(f"{here}: no Width in the listing")
                    wrappers[here] = ("register", int(width[0]["value"].split("'d")[-1]))
                elif body.get("name") == RESET_SYNC:
                    wrappers[here] = ("reset", len(RESET_STAGES))
                else:
                    walk(body.get("members", []), here)
            elif kind == "InstanceArray":
                for index, element in enumerate(member.get("members", [])):
                    walk([dict(element, name=f"{member['name']}[{index}]")], path)
            elif kind == "GenerateBlock":
                if member.get("isUninstantiated"):
                    continue
                walk(member.get("members", []), join(path, member.get("name", "")))
            elif kind == "GenerateBlockArray":
                for block in member.get("members", []):
                    if block.get("kind") != "GenerateBlock" or block.get("isUninstantiated"):
                        continue
                    index = [m for m in block.get("members", [])
                             if m.get("kind") == "Parameter" and m.get("isLocal")]
                    if not index:
                        raise CensusError(f"{join(path, member['name'])}: loop block without its index")
                    walk(block.get("members", []), join(path, f"{member['name']}[{index[0]['value']}]"))

    tops = listing["design"].get("members", [])
    for top in tops:
        if top.get("kind") == "Instance":
            walk(body_of(top).get("members", []), "")
    return wrappers


# Netlist

def netlist_flops(netlist_path, top, clock_pin, data_pin, name_suffix):
    with open(netlist_path) as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    modules = re.findall(r"^\s*module\s+(\S+?)\s*[(;]", text, flags=re.M)
    if modules != [top]:
        raise CensusError(f"{netlist_path}: expected one flat module {top}, found {modules}")
    body = text[text.index("module"):]
    body = body[body.index(";") + 1:]
    if "endmodule" not in body:
        raise CensusError(f"{netlist_path}: no endmodule")
    body = body[:body.rindex("endmodule")]

    suffix = re.compile(name_suffix) if name_suffix else None
    flops = {}
    tie_nets = set()
    for statement in body.split(";"):
        match = STATEMENT.match(statement)
        if not match or match.group("master") in ("input", "output", "inout", "wire", "assign"):
            continue
        pins = {pin.group("pin"): pin.group("net").strip() for pin in PIN.finditer(match.group("pins"))}
        # A cell with one pin and no input is a tie cell
        if len(pins) == 1:
            tie_nets.update(pins.values())
        if clock_pin in pins and data_pin in pins:
            name = plain(match.group("name"))
            if suffix:
                name = suffix.sub("", name)
            flops[name] = plain(pins[data_pin])
    for name, net in flops.items():
        if LITERAL.match(net) or net in tie_nets:
            flops[name] = None
    return flops


def census(wrappers, flops):
    groups = defaultdict(dict)
    unmatched = []
    for name, data in flops.items():
        match = COPY_NAME.match(name)
        if match and match.group("wrapper") in wrappers:
            key = (match.group("wrapper"), match.group("bit"))
        else:
            match = STAGE_NAME.match(name)
            if not (match and match.group("wrapper") in wrappers):
                if ".copies[" in name or "_stage[" in name:
                    unmatched.append(name)
                continue
            key = (match.group("wrapper"), match.group("stage"))
        copy = int(match.group("copy"))
        if copy >= COPIES:
            unmatched.append(name)
            continue
        groups[key][copy] = (name, data)

    # Tied data pins may be shared, as in the first stage of a reset chain
    short = []
    shared = []
    for key, copies in sorted(groups.items()):
        names = sorted(name for name, _ in copies.values())
        nets = [data for _, data in copies.values() if data is not None]
        if len(copies) < COPIES:
            short.append((key, names))
        elif len(set(nets)) < len(nets):
            shared.append((key, names))
    return groups, short, shared, unmatched


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--listing", required=True, help="elaboration listing as AST JSON")
    parser.add_argument("--clock-pin", default="CLK")
    parser.add_argument("--data-pin", default="D")
    parser.add_argument("--name-suffix", default="", help="regular expression cut from flop names")
    parser.add_argument("--details", help="file for the groups, removed bits and short groups")
    args = parser.parse_args()

    try:
        wrappers = rtl_wrappers(args.listing)
        flops = netlist_flops(args.netlist, args.top, args.clock_pin, args.data_pin, args.name_suffix)
    except (CensusError, OSError, ValueError) as error:
        print(f"TMR-CENSUS: {error}", file=sys.stderr)
        return 2
    groups, short, shared, unmatched = census(wrappers, flops)

    rtl_bits = sum(width for _, width in wrappers.values())
    bits = len(groups)
    flop_count = sum(len(copies) for copies in groups.values())
    present = {wrapper for wrapper, _ in groups}
    per_wrapper = defaultdict(int)
    for wrapper, _ in groups:
        per_wrapper[wrapper] += 1

    lines = [
        ("tmr_wrappers_rtl", len(wrappers)),
        ("tmr_wrappers", len(present)),
        ("tmr_bits_rtl", rtl_bits),
        ("tmr_bits", bits),
        ("tmr_bits_removed", rtl_bits - bits),
        ("tmr_flops", flop_count),
        ("tmr_flops_expected", COPIES * bits),
        ("tmr_groups_short", len(short)),
        ("tmr_groups_shared_data", len(shared)),
        ("tmr_names_unmatched", len(unmatched)),
    ]
    for key, value in lines:
        print(f"{key} {value}")

    if args.details:
        with open(args.details, "w") as handle:
            handle.write("# wrapper kind rtl_bits synthesized_bits\n")
            for wrapper, (kind, width) in sorted(wrappers.items()):
                handle.write(f"wrapper {wrapper} {kind} {width} {per_wrapper.get(wrapper, 0)}\n")
            for (wrapper, bit), names in short:
                handle.write(f"short {wrapper} {bit or '-'} {' '.join(names)}\n")
            for (wrapper, bit), names in shared:
                handle.write(f"shared {wrapper} {bit or '-'} {' '.join(names)}\n")
            for name in sorted(unmatched):
                handle.write(f"unmatched {name}\n")

    for (wrapper, bit), names in short[:10]:
        print(f"TMR-CENSUS: {wrapper} bit {bit or '-'} has only {' '.join(names)}", file=sys.stderr)
    for name in unmatched[:20]:
        print(f"TMR-CENSUS: flop {name} matches no protected register of the listing", file=sys.stderr)
    if rtl_bits < bits or unmatched:
        return 2
    # One next-state cone feeds the three copies by design, so a shared data net is reported
    # and does not fail the check
    return 1 if short else 0


if __name__ == "__main__":
    sys.exit(main())
