# =============================================================================
# netlist.py : driver trace through a Yosys gate netlist
# =============================================================================

import collections
import os
import pathlib
import re

CELL_FOLDER = pathlib.Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "verilog" / "stdcell"
# ASAP7 flops, latches and clock gates, the macros, and the Yosys internal
# flops and latches of a generic netlist
SEQUENTIAL = re.compile(r"^(DFF|DHL|DLL|SDF|ICG|fake|\\\$_(DFF|SDFF|ALDFF|DLATCH))")
NAME = r"(?:\\\S+|[A-Za-z_][\w$]*)"
NET = re.compile(r"(%s)\s*(?:\[(\d+)(?::(\d+))?\])?" % NAME)
PARAMETERS = r"(?:#\((?:[^()]|\([^()]*\))*\)\s*)?"
COMMENT = r"(?:/\*[^*]*\*/\s*)?"
INSTANCE = re.compile(r"^\s*(%s)\s+%s(%s)\s*%s\((.*?)\);" % (NAME, PARAMETERS, NAME, COMMENT),
                      re.S | re.M)
MODULE = re.compile(r"^\s*module\s+(%s)(.*?)endmodule" % NAME, re.S | re.M)
PIN = re.compile(r"\.(\w+)\(\s*([^()]*?)\s*\)")
ASSIGN = re.compile(r"^\s*assign\s+(.+?)\s*=\s*(.+?)\s*;", re.M)


def _nets(text):
    """Single-bit nets of a connection, most significant first: a net, a
    bit, a slice or a concatenation of them. A constant bit gives None."""
    text = text.strip()
    if text.startswith("{") and text.endswith("}"):
        result = []
        for item in text[1:-1].split(","):
            result += _nets(item)
        return result
    if not text or text[0].isdigit() or text.startswith("'"):
        width = re.match(r"(\d+)'", text)
        return [None] * (int(width.group(1)) if width else 1)
    found = NET.fullmatch(text)
    if not found:
        return [None]
    name, high, low = found.groups()
    if high is None:
        return [(name, None)]
    if low is None:
        return [(name, int(high))]
    step = -1 if int(high) >= int(low) else 1
    return [(name, bit) for bit in range(int(high), int(low) + step, step)]


def _net(text):
    """The net of a single-bit connection, or None."""
    nets = _nets(text)
    return nets[0] if len(nets) == 1 else None


def output_pins(paths):
    """Output pin names of every module in the model files."""
    result = {}
    for path in paths:
        text = pathlib.Path(path).read_text(errors="replace")
        for module, body in MODULE.findall(text):
            pins = set()
            for line in re.findall(r"^\s*output\s+(?:reg\s+|wire\s+)?(?:\[[^\]]*\]\s*)?([^;]+);",
                                   body, re.M):
                pins.update(item.strip() for item in line.split(",") if item.strip())
            result[module] = pins
    return result


class Netlist:
    """Drivers of the nets of the top module of a netlist. Instances of the
    netlist's own modules are end points of a trace, named by their pin."""

    def __init__(self, path, models=None, top="hmb_top"):
        text = pathlib.Path(path).read_text()
        if models is None and os.environ.get("HMB_GLS_CELLS"):
            models = os.environ["HMB_GLS_CELLS"].split(os.pathsep)
        elif models is None:
            models = sorted(CELL_FOLDER.glob("*RVT*.v"))
        outputs = output_pins(models)
        own = output_pins([path])
        outputs.update(own)
        self.modules = set(own)
        start = re.search(r"^\s*module\s+%s\b" % re.escape(top), text, re.M)
        if start:
            text = text[start.start():text.index("endmodule", start.start())]
        self.driver = {}
        self.inputs = collections.defaultdict(list)
        self.kind = {}
        for kind, name, body in INSTANCE.findall(text):
            if kind in ("module", "assign"):
                continue
            self.kind[name] = kind
            for pin, expr in PIN.findall(body):
                nets = _nets(expr)
                driving = pin in outputs.get(kind, ()) or (kind.startswith("fake") and "out" in pin)
                for index, net in enumerate(nets):
                    if net is None:
                        continue
                    if driving:
                        self.driver[net] = (name, kind, "%s[%d]" % (pin, len(nets) - 1 - index)
                                            if len(nets) > 1 else pin)
                    else:
                        self.inputs[name].append((pin, net))
        self.alias = {}
        for left, right in ASSIGN.findall(text):
            for left_net, right_net in zip(_nets(left), _nets(right)):
                if left_net is not None:
                    self.alias[left_net] = right_net

    def flops_behind(self, port, bit, value=None, limit=8, max_nets=3000):
        """Flops and macros in the fan-in cone of port[bit], nearest first,
        as (instance, kind, pin, net, depth), and the number of gates passed.
        With value (net -> '0', '1', 'x', 'z' or None), only unknown or
        unreadable nets are followed. Simulator lookups are slow on a large
        netlist, so the search stops after max_nets nets."""
        start = (port, bit)
        if start not in self.driver and start not in self.alias:
            start = (port, None)
        queue = collections.deque([(start, 0)])
        seen = {start}
        found = []
        gates = 0
        while queue and len(found) < limit and len(seen) < max_nets:
            net, depth = queue.popleft()
            while net in self.alias and net not in self.driver:
                net = self.alias[net]
                if net is None:
                    break
            if net is None or net not in self.driver:
                continue
            name, kind, pin = self.driver[net]
            if SEQUENTIAL.match(kind) or kind in self.modules:
                found.append((name, kind, pin, net, depth))
                continue
            gates += 1
            for _, source in self.inputs[name]:
                if source in seen:
                    continue
                seen.add(source)
                if value is not None and value(source) in ("0", "1"):
                    continue
                queue.append((source, depth + 1))
        return found, gates

    def trace(self, top, port, bit, limit=8):
        """Text naming the flops that drive port[bit] through unknown nets,
        with their simulated values."""

        def value(net):
            name, index = net
            # an escaped name is looked up with its closing space
            key = name + " " if name.startswith("\\") else name
            try:
                bits = str(top[key].value)[::-1]
                return bits[index or 0].lower()
            except Exception:
                return None

        found, gates = self.flops_behind(port, bit, value, limit)
        if not found:
            return "%s[%d]: no flop found behind it in the netlist" % (port, bit)
        lines = ["%s[%d] is driven through %d gates on unknown nets from:" % (port, bit, gates)]
        for name, kind, pin, net, depth in found:
            lines.append("  %s (%s) %s=%s, %d gates away" % (
                name, kind, pin, value(net) or "?", depth))
        return "\n".join(lines)
