#!/usr/bin/env python3
"""Models the standard cells of a netlist from their Liberty functions, and expands the netlist into them."""
import argparse
import gzip
import pathlib
import re
import sys

CELL_SUFFIX = "_ASAP7_75t_R"
TOKEN = re.compile(r"\s*(?:([A-Za-z_][A-Za-z0-9_]*|[01]\b)|([!*+&|^()])|(\S))")


def read_text(path):
    opener = gzip.open if str(path).endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def group_end(text, start):
    """Index just past the brace that closes the group whose opening brace is at or after start."""
    depth = 0
    for index in range(text.index("{", start), len(text)):
        if text[index] == "{":
            depth += 1
        elif text[index] == "}":
            depth -= 1
            if depth == 0:
                return index + 1
    raise ValueError("unbalanced braces")


def attribute(body, name):
    match = re.search(r"(?<![\w])" + name + r'\s*:\s*"?([^";]*)"?\s*;', body)
    return match.group(1).strip() if match else None


def parse_cells(text, wanted):
    cells = {}
    for match in re.finditer(r"(?<![\w])cell\s*\(\s*\"?(\w+)\"?\s*\)", text):
        name = match.group(1)
        if name not in wanted or name in cells:
            continue
        body = text[match.end():group_end(text, match.end())]
        cell = {"pins": [], "state": None}

        # Pins, skipping the timing and power groups inside them
        for pin in re.finditer(r"(?<![\w])pin\s*\(\s*\"?(\w+)\"?\s*\)", body):
            pin_body = body[pin.end():group_end(body, pin.end())]
            nested = re.sub(r"\{[^{}]*\}", "", pin_body[pin_body.index("{") + 1:])
            while re.search(r"\{[^{}]*\}", nested):
                nested = re.sub(r"\{[^{}]*\}", "", nested)
            direction = attribute(nested, "direction")
            if direction in ("input", "output"):
                cell["pins"].append((pin.group(1), direction, attribute(nested, "function")))

        for kind in ("ff", "latch", "statetable"):
            state = re.search(r"(?<![\w])" + kind + r"\s*\(\s*\"?([\w ]+)\"?\s*,\s*\"?([\w ]+)\"?\s*\)", body)
            if state:
                state_body = body[state.end():group_end(body, state.end())]
                cell["state"] = {"kind": kind, "vars": (state.group(1).strip(), state.group(2).strip())}
                for key in ("clocked_on", "next_state", "clear", "preset", "data_in", "enable"):
                    cell["state"][key] = attribute(state_body, key)
                break
        cells[name] = cell
    return cells


def expression(function, names):
    """Liberty function to a Verilog expression on one-bit signals, with names mapped to their text."""
    out = ""
    previous_operand = False
    position = 0
    while position < len(function):
        match = TOKEN.match(function, position)
        if not match or match.group(3):
            raise ValueError(f"cannot read function {function!r}")
        position = match.end()
        word, symbol = match.group(1), match.group(2)
        if word is None and symbol is None:
            continue
        # Two operands side by side are an AND in Liberty
        if previous_operand and (word is not None or symbol in ("!", "(")):
            out += " & "
        if word in ("0", "1"):
            out += "1'b" + word
            previous_operand = True
        elif word is not None:
            if word not in names:
                raise ValueError(f"unknown name {word} in function {function!r}")
            out += names[word]
            previous_operand = True
        elif symbol in ("!", "("):
            out += "~" if symbol == "!" else "("
            previous_operand = False
        elif symbol == ")":
            out += ")"
            previous_operand = True
        else:
            out += " " + {"*": "&", "+": "|"}.get(symbol, symbol) + " "
            previous_operand = False
    return out


def behaviour(name, cell, pins, store):
    """Statements of one cell, with its pins mapped to their text and its state held in store."""
    state = cell["state"]
    names = {pin: pins.get(pin) for pin, direction, _ in cell["pins"] if direction == "input"}
    if None in names.values():
        raise ValueError(f"{name}: an input is not connected")
    lines = []
    if state:
        if state["kind"] not in ("ff", "latch"):
            raise ValueError(f"{name}: no model for a {state['kind']} cell")
        inputs = dict(names)
        names[state["vars"][0]] = store
        names[state["vars"][1]] = "~" + store
        if state["kind"] == "ff":
            if state["clear"] or state["preset"]:
                raise ValueError(f"{name}: no model for a flop with an asynchronous clear or preset")
            clock = state["clocked_on"].replace(" ", "")
            edge = "negedge" if clock.startswith("!") else "posedge"
            if clock.lstrip("!") not in inputs:
                raise ValueError(f"{name}: cannot read clock {clock!r}")
            lines.append(f"always_ff @({edge} {inputs[clock.lstrip('!')]}) {store} <= "
                         f"{expression(state['next_state'], inputs)};")
        else:
            lines.append(f"always_latch if ({expression(state['enable'], inputs)}) {store} <= "
                         f"{expression(state['data_in'], inputs)};")
    for pin, direction, function in cell["pins"]:
        if direction != "output" or pins.get(pin) is None:
            continue
        if function is None:
            raise ValueError(f"{name}: output {pin} has no function")
        lines.append(f"assign {pins[pin]} = {expression(function, names)};")
    return lines


def model(name, cell):
    pins = {pin: pin for pin, _, _ in cell["pins"]}
    body = behaviour(name, cell, pins, "state")
    ports = [f"{direction} {pin}" for direction in ("input", "output")
             for pin, pin_direction, _ in cell["pins"] if pin_direction == direction]
    declare = ["  logic state;"] if cell["state"] else []
    return (f"module {name} (\n    " + ",\n    ".join(ports) + "\n);\n"
            + "".join(line + "\n" for line in declare + ["  " + line for line in body]) + "endmodule\n")


def operand(text):
    """Connection text as an operand. An escaped name keeps the space that ends it."""
    text = text.strip()
    if text.startswith("\\"):
        return text + " "
    if re.fullmatch(r"[\w$]+(\[\d+\])?", text):
        return text
    return "(" + text + ")"


def expand(netlist, cells, out):
    """Writes the netlist with every standard cell replaced by its statements."""
    count = 0
    with open(netlist) as lines, open(out, "w") as handle:
        for line in lines:
            line = line.rstrip("\n")
            if re.match(r"\s*\(\*.*\*\)\s*$", line):
                continue
            head = re.match(r"(\s*)(\w+" + CELL_SUFFIX + r")\s+(\S+)\s*\($", line)
            if not head:
                handle.write(line + "\n")
                continue
            indent, kind, instance = head.groups()
            pins = {}
            for item in lines:
                if re.match(r"\s*\);\s*$", item):
                    break
                connection = re.match(r"\s*\.(\w+)\((.*)\),?\s*$", item)
                if not connection:
                    raise ValueError(f"cannot read connection {item.strip()!r} of {instance}")
                pins[connection.group(1)] = operand(connection.group(2)) if connection.group(2).strip() else None
            # The state takes the instance name, so a flop keeps its name in the netlist
            store = (instance + "__state ") if instance.startswith("\\") else instance + "__state"
            body = behaviour(kind, cells[kind], pins, store)
            if cells[kind]["state"]:
                body.insert(0, f"logic {store};")
            handle.write("".join(indent + statement + "\n" for statement in body))
            count += 1
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="netlist whose cells are modelled")
    parser.add_argument("--models", required=True, help="cell models to write")
    parser.add_argument("--expand", help="copy of the netlist to write with the cells replaced by their statements")
    parser.add_argument("liberty", nargs="+")
    args = parser.parse_args()

    instances = re.findall(r"^\s*(\w+" + CELL_SUFFIX + r")\s", read_text(args.netlist), re.M)
    wanted = set(instances)
    cells = {}
    for path in args.liberty:
        cells.update({name: cell for name, cell in parse_cells(read_text(path), wanted).items()
                      if name not in cells})
    missing = sorted(wanted - set(cells))
    if missing:
        sys.exit("no Liberty cell for " + " ".join(missing))

    try:
        text = [model(name, cells[name]) for name in sorted(cells)]
        pathlib.Path(args.models).write_text(
            "// Cell models from the Liberty functions, written by dv/gls/gen_cells.py\n"
            "`default_nettype none\n\n" + "\n".join(text) + "\n`default_nettype wire\n")
        print(f"{len(cells)} cell models in {args.models}")
        if args.expand:
            count = expand(args.netlist, cells, args.expand)
            if count != len(instances):
                sys.exit(f"expanded {count} of {len(instances)} cells")
            print(f"{count} cells expanded into {args.expand}")
    except ValueError as error:
        sys.exit(str(error))


if __name__ == "__main__":
    main()
