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
MODULE_START = re.compile(r"^\s*module\s+(%s)" % NAME, re.M)
MODULE_END = re.compile(r"^\s*endmodule\b", re.M)
PIN = re.compile(r"\.(\\\S+|\w+)\s*\(\s*([^()]*?)\s*\)")
ASSIGN = re.compile(r"^\s*assign\s+(.+?)\s*=\s*(.+?)\s*;", re.M)
DECLARATION = re.compile(r"^\s*(input|output|inout|wire|reg)\s+(?:signed\s+)?"
                         r"(?:\[(-?\d+):(-?\d+)\]\s*)?([^;]+);", re.M)


def _split(text):
    """Items of a concatenation body, split at its own commas."""
    items, depth, start = [], 0, 0
    for index, char in enumerate(text):
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
        elif char == "," and depth == 0:
            items.append(text[start:index])
            start = index + 1
    items.append(text[start:])
    return items


def _nets(text, ranges=None):
    """Single-bit nets of a connection, most significant first: a net, a
    bit, a slice or a concatenation of them. A constant bit gives None. A
    whole vector is expanded with its declared range from ranges."""
    text = text.strip()
    if text.startswith("{") and text.endswith("}"):
        result = []
        for item in _split(text[1:-1]):
            result += _nets(item, ranges)
        return result
    if not text or text[0].isdigit() or text.startswith("'"):
        width = re.match(r"(\d+)'", text)
        return [None] * (int(width.group(1)) if width else 1)
    found = NET.fullmatch(text)
    if not found:
        return [None]
    name, high, low = found.groups()
    if high is None and ranges and name in ranges:
        high, low = ranges[name]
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


def _bit_of(ranges, pin, index, count):
    """Bit of a port for the index-th net, most significant first, of a
    connection of count nets."""
    if pin not in ranges:
        return None if count == 1 else count - 1 - index
    high, low = ranges[pin]
    return high - index if high >= low else high + index


def _index_of(ranges, pin, bit, count):
    """Position, most significant first, of a port bit in a connection."""
    if pin not in ranges:
        return 0 if bit is None else count - 1 - bit
    high, low = ranges[pin]
    return high - bit if high >= low else bit - high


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


def _escaped(name):
    """An escaped name as the simulator looks it up, with its closing space."""
    return name + " " if name.startswith("\\") else name


class Module:
    """Drivers, loads and instance connections of one netlist module."""

    def __init__(self, name, text, outputs):
        self.name = name
        self.ports = {}
        self.ranges = {}
        for kind, high, low, names in DECLARATION.findall(text):
            for item in names.split(","):
                item = item.strip()
                if not item:
                    continue
                if kind != "wire" and kind != "reg":
                    self.ports[item] = kind
                if high:
                    self.ranges[item] = (int(high), int(low))
        self.driver = {}
        self.inputs = collections.defaultdict(list)
        self.pins = {}
        self.kind = {}
        self.spans = {}
        for found in INSTANCE.finditer(text):
            kind, instance, body = found.groups()
            if kind in ("module", "assign"):
                continue
            self.kind[instance] = kind
            self.spans[instance] = found.span()
            for pin, expr in PIN.findall(body):
                nets = _nets(expr, self.ranges)
                self.pins[(instance, pin)] = nets
                driving = pin in outputs.get(kind, ()) or (kind.startswith("fake") and "out" in pin)
                for index, net in enumerate(nets):
                    if net is None:
                        continue
                    if driving:
                        self.driver[net] = (instance, kind, pin, index, len(nets))
                    else:
                        self.inputs[instance].append((pin, net))
        self.alias = {}
        for left, right in ASSIGN.findall(text):
            for left_net, right_net in zip(_nets(left, self.ranges), _nets(right, self.ranges)):
                if left_net is not None:
                    self.alias[left_net] = right_net


class Netlist:
    """Drivers of the nets of a hierarchical netlist from its top module. The
    trace enters an instance of a netlist module through its output port and
    leaves it through an input port to the net that the parent connects."""

    def __init__(self, path, models=None, top="hmb_top"):
        self.text = pathlib.Path(path).read_text()
        if models is None and os.environ.get("HMB_GLS_CELLS"):
            models = os.environ["HMB_GLS_CELLS"].split(os.pathsep)
        elif models is None:
            models = sorted(CELL_FOLDER.glob("*RVT*.v"))
        self.outputs = output_pins(models)

        # module spans and their output ports
        self.spans = {}
        for start in MODULE_START.finditer(self.text):
            end = MODULE_END.search(self.text, start.end())
            if end:
                self.spans[start.group(1)] = (start.start(), end.end())
        self.modules = set(self.spans)
        for name, (start, end) in self.spans.items():
            body = self.text[start:end]
            pins = set()
            for line in re.findall(r"^\s*output\s+(?:reg\s+|wire\s+)?(?:\[[^\]]*\]\s*)?([^;]+);",
                                   body, re.M):
                pins.update(item.strip() for item in line.split(",") if item.strip())
            self.outputs[name] = pins

        if top not in self.spans:
            raise ValueError("module %s not found in %s" % (top, path))
        self.top = top
        self.parsed = {}

    def module(self, name):
        if name not in self.parsed:
            start, end = self.spans[name]
            self.parsed[name] = Module(name, self.text[start:end], self.outputs)
        return self.parsed[name]

    def module_of(self, path):
        """Module of the instance path below the top module."""
        module = self.module(self.top)
        for instance in path:
            module = self.module(module.kind[instance])
        return module

    def _step(self, path, net):
        """The driver of net in the module at path, through assigns and
        across module ports: (path, net, driver) or None when undriven."""
        for _ in range(10000):
            module = self.module_of(path)
            while net in module.alias and net not in module.driver:
                net = module.alias[net]
                if net is None:
                    return None
            if net in module.driver:
                instance, kind, pin, index, count = module.driver[net]
                if kind not in self.modules:
                    return path, net, module.driver[net]
                child = self.module(kind)
                path = path + (instance,)
                net = (pin, _bit_of(child.ranges, pin, index, count))
                continue
            name, bit = net
            if not path or module.ports.get(name) != "input":
                return None
            parent = self.module_of(path[:-1])
            nets = parent.pins.get((path[-1], name))
            if not nets:
                return None
            net = nets[_index_of(module.ranges, name, bit, len(nets))]
            path = path[:-1]
            if net is None:
                return None
        raise RuntimeError("assign or port loop at %r" % (net,))

    def flops_behind(self, port, bit, value=None, limit=8, max_nets=3000):
        """Flops and macros in the fan-in cone of port[bit], nearest first,
        as (instance path, kind, pin, (path, net), depth), and the number of
        gates passed. With value ((path, net) -> '0', '1', 'x', 'z' or None),
        only unknown or unreadable nets are followed. Simulator lookups are
        slow on a large netlist, so the search stops after max_nets nets."""
        top = self.module(self.top)
        start = (port, bit)
        if start not in top.driver and start not in top.alias:
            start = (port, None)
        start = ((), start)
        queue = collections.deque([(start, 0)])
        seen = {start}
        found = []
        gates = 0
        while queue and len(found) < limit and len(seen) < max_nets:
            (path, net), depth = queue.popleft()
            step = self._step(path, net)
            if step is None:
                continue
            path, net, (instance, kind, pin, index, count) = step
            if SEQUENTIAL.match(kind):
                pin = "%s[%d]" % (pin, count - 1 - index) if count > 1 else pin
                found.append((path + (instance,), kind, pin, (path, net), depth))
                continue
            gates += 1
            for _, source in self.module_of(path).inputs[instance]:
                source = (path, source)
                if source in seen:
                    continue
                seen.add(source)
                if value is not None and value(source) in ("0", "1"):
                    continue
                queue.append((source, depth + 1))
        return found, gates

    def with_x(self, path):
        """Netlist text with the D input of the flop at path tied to x."""
        module = self.module_of(path[:-1])
        begin, _ = self.spans[module.name]
        start, end = module.spans[path[-1]]
        body, count = re.subn(r"\.D\s*\([^()]*\)", ".D(1'bx)", self.text[begin + start:begin + end],
                              count=1)
        if count != 1:
            raise ValueError("%s has no D input" % name_of(path))
        return self.text[:begin + start] + body + self.text[begin + end:]

    def trace(self, top, port, bit, limit=8):
        """Text naming the flops that drive port[bit] through unknown nets,
        with their simulated values."""

        children = {}

        def child(path, handle, name, scope=False):
            # An escaped name with a dot is taken for an array element, and
            # nothing below such a scope is found by name, so these come from
            # the listing of their parent.
            if not scope and path not in children and "." not in name:
                try:
                    return handle[_escaped(name)]
                except Exception:
                    pass
            if path not in children:
                children[path] = {item._name: item for item in handle}
            return children[path][name.lstrip("\\")]

        def value(node):
            path, (name, index) = node
            try:
                handle = top
                for depth, instance in enumerate(path):
                    handle = child(path[:depth], handle, instance, scope=True)
                bits = str(child(path, handle, name).value)[::-1]
                return bits[index or 0].lower()
            except Exception:
                return None

        found, gates = self.flops_behind(port, bit, value, limit)
        if not found:
            return "%s[%d]: no flop found behind it in the netlist" % (port, bit)
        lines = ["%s[%d] is driven through %d gates on unknown nets from:" % (port, bit, gates)]
        for path, kind, pin, node, depth in found:
            lines.append("  %s (%s) %s=%s, %d gates away" % (
                name_of(path), kind, pin, value(node) or "?", depth))
        return "\n".join(lines)


def name_of(path):
    """Hierarchical name of an instance path, with / between levels and
    without the escape of an escaped name."""
    return "/".join(name[1:] if name.startswith("\\") else name for name in path)
