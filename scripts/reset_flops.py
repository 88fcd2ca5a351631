#!/usr/bin/env python3
import argparse
import collections
import re
import sys
from pathlib import Path

FLOP_CELL = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
LATCH_CELL = re.compile(r"^(DHL|DLL)")
BUFFER_CELL = re.compile(r"^(BUF|HB|INV)")
RESET_PINS = ("RESETN", "SETN")
OUTPUT_PINS = ("QN", "Q")
TIE_HIGH = {"TIEHIx1_ASAP7_75t_R": "H"}
TIE_LOW = {"TIELOx1_ASAP7_75t_R": "L"}
GROUP_BITS = 1024

# NETLIST
STATEMENT = re.compile(r"\s*(.*?);", re.S)
INSTANCE = re.compile(r"^(\S+)\s+(\\\S+|\S+)\s*\((.*)\)$", re.S)
PIN = re.compile(r"\.(\\\S+\s|[\w$]+)\s*\(\s*(.*?)\s*\)\s*(?:,|$)", re.S)
PORT_DECL = re.compile(r"^(input|output|inout)\s+(?:\[\s*(\d+)\s*:\s*(\d+)\s*\]\s*)?(.*)$", re.S)
ASSIGN = re.compile(r"^assign\s+(.*?)\s*=\s*(.*)$", re.S)
CONSTANT = re.compile(r"^1'[bh]([01])$")


def plain(name):
    name = name.strip()
    return name[1:].strip() if name.startswith("\\") else name


class Module:
    def __init__(self, name, ports):
        self.name = name
        self.ports = ports
        self.inputs = set()
        self.instances = []  # (cell or module, instance name, {pin: net})
        self.aliases = {}  # net -> net or constant


def parse(path):
    text = Path(path).read_text()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    modules = {}
    for match in re.finditer(r"\bmodule\s+(\\\S+|[\w$]+)\s*\((.*?)\)\s*;(.*?)\bendmodule", text, re.S):
        module = Module(plain(match.group(1)), [plain(p) for p in match.group(2).split(",")])
        for statement in STATEMENT.finditer(match.group(3)):
            body = statement.group(1).strip()
            if not body:
                continue
            port = PORT_DECL.match(body)
            if port:
                if port.group(1) == "input":
                    for name in port.group(4).split(","):
                        name = plain(name)
                        if port.group(2) is None:
                            module.inputs.add(name)
                        else:
                            high, low = int(port.group(2)), int(port.group(3))
                            for bit in range(min(high, low), max(high, low) + 1):
                                module.inputs.add("%s[%d]" % (name, bit))
                continue
            if body.startswith(("wire", "reg", "output", "inout")):
                continue
            assign = ASSIGN.match(body)
            if assign:
                module.aliases[normal_net(assign.group(1))] = normal_net(assign.group(2))
                continue
            instance = INSTANCE.match(body)
            if not instance:
                sys.exit("%s: unparsed statement in module %s: %s" % (path, module.name, body[:120]))
            pins = {plain(pin): normal_net(net) for pin, net in PIN.findall(instance.group(3))}
            module.instances.append((plain(instance.group(1)), plain(instance.group(2)), pins))
        modules[module.name] = module
    return modules


def normal_net(net):
    net = net.strip()
    if net.startswith("\\"):
        parts = net[1:].split(None, 1)
        return parts[0] + (parts[1].replace(" ", "") if len(parts) > 1 else "")
    return net.replace(" ", "")


# RESET NETS
class Resolver:
    """Tells whether a net of an instance path is tied high, tied low or driven by logic."""

    def __init__(self, modules):
        self.modules = modules
        self.memo = {}
        self.ties = {}
        self.buffers = {}
        for module in modules.values():
            ties, buffers = {}, {}
            for cell, _, pins in module.instances:
                if cell in TIE_HIGH:
                    ties[pins.get(TIE_HIGH[cell])] = "1"
                if cell in TIE_LOW:
                    ties[pins.get(TIE_LOW[cell])] = "0"
                if BUFFER_CELL.match(cell) and "A" in pins and "Y" in pins:
                    buffers[pins["Y"]] = (pins["A"], cell.startswith("INV"))
            self.ties[module.name] = ties
            self.buffers[module.name] = buffers

    def value(self, chain, net):
        """chain: list of (module, {pin: net of the parent}) from the top down."""
        key = (tuple(id(pins) for _, pins in chain), net)
        if key in self.memo:
            return self.memo[key]
        module, pins = chain[-1]
        seen = set()
        while net in module.aliases and net not in seen:
            seen.add(net)
            net = module.aliases[net]
        constant = CONSTANT.match(net)
        if constant:
            result = constant.group(1)
        elif net in self.ties[module.name]:
            result = self.ties[module.name][net]
        elif net in self.buffers[module.name]:
            source, invert = self.buffers[module.name][net]
            result = self.value(chain, source)
            if invert and result in ("0", "1"):
                result = "1" if result == "0" else "0"
        elif net in module.inputs and len(chain) > 1 and net in pins:
            result = self.value(chain[:-1], pins[net])
        elif net in module.inputs and len(chain) > 1:
            result = "unconnected"
        else:
            result = "logic"
        self.memo[key] = result
        return result


def register_of(instance):
    """RTL register of a flop instance name, without bit indices and cell suffix."""
    name = instance.split("$_")[0]
    return re.sub(r"\[\d+\]", "", name)


def walk(modules, top):
    """Yields (path, module chain, cell, pins) for every leaf cell below top."""
    stack = [([], [(modules[top], {})])]
    while stack:
        path, chain = stack.pop()
        module = chain[-1][0]
        for cell, name, pins in module.instances:
            if cell in modules:
                stack.append((path + [name], chain + [(modules[cell], pins)]))
            else:
                yield path + [name], chain, cell, pins


def reference(path):
    parts = []
    for name in path:
        parts.append(name if re.fullmatch(r"[A-Za-z_][\w$]*", name) else "\\" + name + " ")
    return ".".join(parts)


def base_module(name):
    return re.sub(r"__[0-9a-f]{8}(\$\d+)?$", "", name)


# GENERATE
def generate(args):
    modules = parse(args.netlist)
    if args.top not in modules:
        sys.exit("no module %s in %s" % (args.top, args.netlist))
    resolver = Resolver(modules)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    reset_flops, unreset = [], collections.Counter()
    latches = []
    with open(out / "flops.tsv", "w") as table:
        table.write("instance\tcell\treset\tmodule\tregister\n")
        for path, chain, cell, pins in walk(modules, args.top):
            if LATCH_CELL.match(cell):
                latches.append("/".join(path))
                continue
            if not FLOP_CELL.match(cell):
                continue
            live = [pin for pin in RESET_PINS
                    if pin in pins and resolver.value(chain, pins[pin]) not in ("1",)]
            pin = next((p for p in OUTPUT_PINS if p in pins), None)
            module = base_module(chain[-1][0].name)
            register = register_of(path[-1])
            table.write("%s\t%s\t%s\t%s\t%s\n" % ("/".join(path), cell, ",".join(live) or "none",
                                                  module, register))
            if live:
                if pin is None:
                    sys.exit("flop %s has no output pin" % "/".join(path))
                reset_flops.append((path, pin, module, register))
            else:
                unreset[(module, register)] += 1

    groups = [reset_flops[i:i + GROUP_BITS] for i in range(0, len(reset_flops), GROUP_BITS)]
    with open(out / "memc_gls_flops.sv", "w") as monitor:
        monitor.write("// Generated by scripts/reset_flops.py from %s; not to be edited.\n" % Path(args.netlist).name)
        monitor.write("module memc_gls_flops;\n\n")
        monitor.write("  localparam int Groups = %d;\n" % len(groups))
        monitor.write("  wire [%d:0] groups[Groups];\n\n" % (GROUP_BITS - 1))
        for index, group in enumerate(groups):
            bits = ["%s.%s.%s" % (args.scope, reference(path), pin) for path, pin, _, _ in group]
            bits += ["1'b0"] * (GROUP_BITS - len(group))
            monitor.write("  assign groups[%d] = {\n    %s\n  };\n" % (index, ",\n    ".join(reversed(bits))))
        monitor.write(MONITOR_BODY)
    with open(out / "reset_flops.tsv", "w") as table:
        table.write("group\tbit\tinstance\tmodule\tregister\n")
        for index, group in enumerate(groups):
            for bit, (path, _, module, register) in enumerate(group):
                table.write("%d\t%d\t%s\t%s\t%s\n" % (index, bit, "/".join(path), module, register))
    with open(out / "unreset.tsv", "w") as table:
        table.write("module\tregister\tflops\n")
        for (module, register), count in sorted(unreset.items()):
            table.write("%s\t%s\t%d\n" % (module, register, count))

    total = sum(unreset.values())
    print("flops with a reset: %d, without: %d in %d registers of %d modules, latches: %d" %
          (len(reset_flops), total, len(unreset), len({m for m, _ in unreset}), len(latches)))
    for name in latches[:20]:
        print("latch: %s" % name)
    return 1 if latches else 0


MONITOR_BODY = """
  bit          armed = 0;
  bit          seen[Groups][%d];
  int unsigned samples = 0;
  int unsigned unknown_flops = 0;

  always @(negedge `GLS_CLOCK) begin
    if (`GLS_RESET === 1'b0) armed = 1;
    if (armed) begin
      samples++;
      for (int group = 0; group < Groups; group++) begin
        if ($isunknown(groups[group])) begin
          for (int bit_index = 0; bit_index < %d; bit_index++) begin
            if ($isunknown(groups[group][bit_index]) && !seen[group][bit_index]) begin
              seen[group][bit_index] = 1;
              unknown_flops++;
              $display("FLOP_UNKNOWN %%0d %%0d at sample %%0d", group, bit_index, samples);
            end
          end
        end
      end
    end
  end

  final $display("FLOP_METRIC samples %%0d flops %%0d unknown %%0d", samples, Groups * %d, unknown_flops);

endmodule
""" % (GROUP_BITS, GROUP_BITS, GROUP_BITS)


# JUDGE
def judge(args):
    out = Path(args.out)
    for path in (out / "reset_flops.tsv", Path(args.log), Path(args.exceptions)):
        if not path.is_file():
            print("%s is missing" % path)
            return 1
    flops = {}
    with open(out / "reset_flops.tsv") as table:
        next(table)
        for line in table:
            group, bit, instance, module, register = line.rstrip("\n").split("\t")
            flops[(int(group), int(bit))] = (instance, module, register)

    exceptions = []
    with open(args.exceptions) as table:
        for line in table:
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 3 or not fields[2].strip():
                sys.exit("%s: every row needs a module, a register pattern and a reason: %r" %
                         (args.exceptions, line))
            exceptions.append((fields[0], re.compile(fields[1] + "$"), fields[2], []))

    metric = None
    unknown = []
    for line in open(args.log, errors="replace"):
        if line.startswith("FLOP_METRIC"):
            metric = line.split()
        match = re.match(r"FLOP_UNKNOWN (\d+) (\d+) at sample (\d+)", line)
        if match:
            key = (int(match.group(1)), int(match.group(2)))
            if key not in flops:
                sys.exit("unparsed monitor line: %s" % line.strip())
            unknown.append((flops[key], int(match.group(3))))
    if metric is None or int(metric[2]) == 0:
        print("the monitor of the flops with a reset did not run or took no sample")
        return 1

    failures = collections.OrderedDict()
    for (instance, module, register), sample in unknown:
        for name, pattern, _, used in exceptions:
            if name == module and pattern.match(register):
                used.append(instance)
                break
        else:
            failures.setdefault((module, register), []).append((instance, sample))

    print("reset flops sampled %s times, %d went unknown, %d of them listed as exceptions" %
          (metric[2], len(unknown), len(unknown) - sum(len(v) for v in failures.values())))
    for name, pattern, reason, used in exceptions:
        print("exception %s %s: %d flops (%s)" % (name, pattern.pattern[:-1], len(used), reason))
    for (module, register), items in failures.items():
        first = min(items, key=lambda item: item[1])
        print("unknown after reset: %s %s, %d flops, first %s at sample %d" %
              (module, register, len(items), first[0], first[1]))
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(
        description="Flops of a netlist with and without a reset, and the check that no flop "
        "with a reset went unknown in a gate-level run")
    commands = parser.add_subparsers(dest="command", required=True)
    make = commands.add_parser("generate")
    make.add_argument("netlist")
    make.add_argument("top")
    make.add_argument("scope", help="hierarchical name of the netlist top in the testbench")
    make.add_argument("out")
    check = commands.add_parser("judge")
    check.add_argument("out")
    check.add_argument("log")
    check.add_argument("exceptions")
    args = parser.parse_args()
    return generate(args) if args.command == "generate" else judge(args)


if __name__ == "__main__":
    sys.exit(main())
