#!/usr/bin/env python3
# ============================================================================
# gls_bench.py : netlist renaming and gate-level bench generation
# ============================================================================

import argparse
import os
import re
import sys

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+|reg\s+)?(?:signed\s+)?(?:\[(\d+):(\d+)\]\s*)?(\\\S+|[A-Za-z_][\w$]*)\s*;\s*$")
MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")


def fail(message):
    print(f"gls_bench: {message}", file=sys.stderr)
    sys.exit(1)


# ----------------------------------------------------------------------------
# Netlist reading
# ----------------------------------------------------------------------------

def module_names(lines):
    return [m.group(1) for m in map(MODULE.match, lines) if m]


def ports(lines, top):
    """Ports of the top module in header order, as (direction, name, width)."""
    start = None
    for k, line in enumerate(lines):
        m = MODULE.match(line)
        if m and m.group(1) == top:
            start = k
            break
    if start is None:
        fail(f"no module {top} in the netlist")

    header = ""
    k = start
    while ";" not in header:
        header += lines[k]
        k += 1
    names = re.sub(r"^\s*module\s+\S+\s*\(|\)\s*;.*$", "", header, flags=re.S)
    order = [n.strip() for n in names.split(",") if n.strip()]

    found = {}
    while k < len(lines) and not lines[k].lstrip().startswith("endmodule"):
        m = PORT.match(lines[k])
        if m:
            msb, lsb = m.group(2), m.group(3)
            width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
            found[m.group(4)] = (m.group(1), m.group(4), width)
        elif re.match(r"^\s*(input|output|inout)\b", lines[k]):
            fail(f"unparsed port declaration: {lines[k].strip()}")
        k += 1

    missing = [n for n in order if n not in found]
    if missing or len(found) != len(order):
        fail(f"ports of {top} do not match its header: missing {missing}")
    return [found[n] for n in order]


def read(path):
    try:
        with open(path) as f:
            return f.read().splitlines(keepends=True)
    except OSError as error:
        fail(str(error))


# ----------------------------------------------------------------------------
# Renaming
# ----------------------------------------------------------------------------

def rename(args):
    lines = read(args.netlist)
    names = set(module_names(lines))
    if args.top not in names:
        fail(f"no module {args.top} in the netlist")
    renamed = 0
    with open(args.out, "w") as out:
        for line in lines:
            m = re.match(r"^(\s*module\s+|\s*)(\\\S+|[A-Za-z_][\w$]*)(?=[\s(])", line)
            if m and m.group(2) in names:
                name = m.group(2)
                new = "\\" + args.prefix + name[1:] if name.startswith("\\") else args.prefix + name
                line = m.group(1) + new + line[m.end():]
                renamed += 1
            out.write(line)
    print(f"gls_bench: {len(names)} modules renamed with prefix {args.prefix}, {renamed} lines changed")


def plain(args):
    """Escaped module names as plain identifiers, one file per module in a
    folder, and a hier_block line for every module whose name starts with
    one of the given RTL modules."""
    lines = read(args.netlist)
    names = module_names(lines)
    table = {}
    for name in names:
        new = re.sub(r"\W", "_", name[1:]) if name.startswith("\\") else name
        while new in table.values() or (new != name and new in names):
            new += "_"
        table[name] = new

    # Verilator finds each module in its own file through -y, so every
    # hierarchy block reads only the modules below it.
    os.makedirs(args.folder, exist_ok=True)
    out = None
    for line in lines:
        m = re.match(r"^(\s*module\s+|\s*)(\\\S+|[A-Za-z_][\w$]*)(?=[\s(])", line)
        if m and m.group(2) in table:
            if m.group(1).strip() == "module":
                if out:
                    out.close()
                out = open(os.path.join(args.folder, table[m.group(2)] + ".v"), "w")
            line = m.group(1) + table[m.group(2)] + line[m.end():]
        if out:
            out.write(line)
        if line.lstrip().startswith("endmodule") and out:
            out.close()
            out = None

    blocks = sorted(new for new in table.values()
                    if new != args.top and any(re.match(rf"{b}(_hld_dfe_top_|$)", new) for b in args.hier_block or []))
    with open(args.vlt, "w") as vlt:
        vlt.write("`verilator_config\n")
        for block in blocks:
            vlt.write(f'hier_block -module "{block}"\n')
    escaped = sum(1 for n in names if n.startswith("\\"))
    print(f"gls_bench: {len(names)} modules, {escaped} renamed, {len(blocks)} hierarchy blocks")


def extract(args):
    """The netlist module of an RTL module with every module below it, the
    module under its RTL name and the others under plain names. A netlist
    of the whole design holds one module per set of parameters."""
    lines = read(args.netlist)
    starts = [k for k, line in enumerate(lines) if MODULE.match(line)]
    bodies = {}
    for k in starts:
        name = MODULE.match(lines[k]).group(1)
        end = k
        while not lines[end].lstrip().startswith("endmodule"):
            end += 1
        bodies[name] = lines[k:end + 1]
    roots = [n for n in bodies if n == args.top or n.startswith("\\" + args.top + "$")]
    if len(roots) != 1:
        fail(f"{len(roots)} netlist modules of {args.top}, expected one")

    def plain_name(name):
        return re.sub(r"\W", "_", name[1:]) if name.startswith("\\") else name

    keep, queue = [], [roots[0]]
    while queue:
        name = queue.pop()
        if name in keep:
            continue
        keep.append(name)
        for line in bodies[name][1:]:
            m = re.match(r"^\s*(\\\S+|[A-Za-z_][\w$]*)(?=[\s(])", line)
            if m and m.group(1) in bodies:
                queue.append(m.group(1))

    table = {n: plain_name(n) for n in keep}
    table[roots[0]] = args.top
    with open(args.out, "w") as out:
        for name in keep:
            for line in bodies[name]:
                m = re.match(r"^(\s*module\s+|\s*)(\\\S+|[A-Za-z_][\w$]*)(?=[\s(])", line)
                if m and m.group(2) in table:
                    line = m.group(1) + table[m.group(2)] + line[m.end():]
                out.write(line)
            out.write("\n")
    print(f"gls_bench: {args.top} is netlist module {roots[0].strip()} with {len(keep) - 1} modules below it")


# ----------------------------------------------------------------------------
# Side-by-side bench, RTL against netlist
# ----------------------------------------------------------------------------

def random_value(width):
    words = (width + 31) // 32
    if words == 1:
        return "$urandom"
    return "{" + ", ".join(["$urandom"] * words) + "}"


def stimulus(items):
    """Input name to (kind, value, weight base, first random clock, value
    before it)."""
    table = {}
    for item in items or []:
        item, _, hold = item.partition("@")
        m = re.fullmatch(r"(\d+)(?::([0-9A-Fa-f]+))?", hold)
        if hold and not m:
            fail(f"stimulus {item}@{hold} is not held as @CLOCK or @CLOCK:VALUE")
        start = int(m.group(1)) if hold else 0
        before = int(m.group(2), 16) if hold and m.group(2) else 0
        m = re.fullmatch(r"(\w+)=(\d+)/(\d+)", item)
        if m:
            table[m.group(1)] = ("weight", int(m.group(2)), int(m.group(3)), start, before)
            continue
        m = re.fullmatch(r"(\w+)~", item)
        if m:
            table[m.group(1)] = ("toggle", 0, 0, start, before)
            continue
        m = re.fullmatch(r"(\w+)\+", item)
        if m:
            table[m.group(1)] = ("count", 0, 0, start, before)
            continue
        m = re.fullmatch(r"(\w+):([0-9A-Fa-f]+)", item)
        if m:
            table[m.group(1)] = ("constant", int(m.group(2), 16), 0, start, before)
            continue
        m = re.fullmatch(r"(\w+)&([0-9A-Fa-f]+)", item)
        if not m:
            fail(f"stimulus {item} is neither NAME=A/B, NAME&MASK, NAME:VALUE, NAME~ nor NAME+")
        table[m.group(1)] = ("mask", int(m.group(2), 16), 0, start, before)
    return table


def compare(args):
    port_list = ports(read(args.netlist), args.top)
    inputs = [p for p in port_list if p[0] == "input" and p[1] not in ("clk", "rst_n")]
    outputs = [p for p in port_list if p[0] == "output"]
    table = stimulus(args.stimulus)
    qualifiers = {}
    for item in args.qualify or []:
        m = re.fullmatch(r"(\w+)\?from=(\d+)", item)
        if m and m.group(1) in {p[1] for p in outputs}:
            qualifiers[m.group(1)] = ("from", m.group(2))
            continue
        m = re.fullmatch(r"(\w+)\?(\w+)=([01])", item)
        if not m or m.group(1) not in {p[1] for p in outputs} or m.group(2) not in {p[1] for p in outputs}:
            fail(f"qualifier {item} is neither OUTPUT?FLAG=0|1 over outputs of {args.top} nor OUTPUT?from=CLOCK")
        qualifiers[m.group(1)] = (m.group(2), m.group(3))
    unknown = set(table) - {p[1] for p in inputs}
    if unknown:
        fail(f"stimulus names no input of {args.top}: {sorted(unknown)}")
    input_names = {p[1] for p in port_list if p[0] == "input"}
    if "clk" not in input_names and "rst_n" in input_names:
        fail(f"{args.top} has rst_n but no clk input")
    parameters = []
    for item in args.param or []:
        m = re.fullmatch(r"([A-Za-z_]\w*)=(\S+)", item)
        if not m:
            fail(f"parameter {item} is not NAME=VALUE")
        parameters.append(f".{m.group(1)}({m.group(2)})")

    # A unit without rst_n is compared from the first clock of the bench
    first_check = "reset_clocks" if "rst_n" in input_names else "0"

    v = []
    v.append("`timescale 1ns / 1ps\n\nmodule gls_compare_tb;\n\n")
    v.append("    reg clk = 1'b0;\n    reg rst_n = 1'b0;\n")
    for _, name, width in inputs:
        v.append(f"    reg [{width - 1}:0] {name};\n")
    for _, name, width in outputs:
        v.append(f"    wire [{width - 1}:0] rtl_{name};\n    wire [{width - 1}:0] gate_{name};\n")
        v.append(f"    reg [{width - 1}:0] last_{name};\n    integer toggles_{name};\n")
        v.append(f"    integer errors_{name};\n    integer first_{name};\n    integer final_{name};\n")
    v.append("\n    integer seed;\n    integer clocks;\n    integer reset_clocks;\n    integer clock;\n")
    v.append("    integer compared;\n    integer mismatches;\n\n")

    for prefix, module in (("rtl", args.top), ("gate", args.gate_top)):
        if prefix == "rtl" and parameters:
            module += " #(" + ", ".join(parameters) + ")"
        v.append(f"    {module} {prefix} (\n")
        connections = []
        for direction, name, _ in port_list:
            signal = f"{prefix}_{name}" if direction == "output" else name
            connections.append(f"        .{name}({signal})")
        v.append(",\n".join(connections) + "\n    );\n\n")

    v.append("    task check;\n        begin\n")
    for _, name, _ in outputs:
        condition = f"rtl_{name} !== gate_{name}"
        if name in qualifiers and qualifiers[name][0] == "from":
            condition = f"clock >= {qualifiers[name][1]} && {condition}"
        elif name in qualifiers:
            flag, value = qualifiers[name]
            condition = f"rtl_{flag} == {value} && {condition}"
        v.append(f"            if ({condition}) begin\n")
        v.append("                mismatches = mismatches + 1;\n")
        v.append(f"                errors_{name} = errors_{name} + 1;\n")
        v.append(f"                if (first_{name} < 0) first_{name} = clock;\n")
        v.append(f"                final_{name} = clock;\n")
        v.append("                if (mismatches <= 20)\n")
        v.append(f"                    $display(\"mismatch clock %0d {name} rtl %h gate %h\", clock, rtl_{name}, gate_{name});\n")
        v.append("            end\n")
        v.append(f"            if (compared > 0 && rtl_{name} !== last_{name}) toggles_{name} = toggles_{name} + 1;\n")
        v.append(f"            last_{name} = rtl_{name};\n")
    v.append("            compared = compared + 1;\n        end\n    endtask\n\n")

    v.append("    initial begin\n")
    v.append("        if (!$value$plusargs(\"seed=%d\", seed)) seed = 1;\n")
    v.append(f"        if (!$value$plusargs(\"clocks=%d\", clocks)) clocks = {args.clocks};\n")
    v.append(f"        if (!$value$plusargs(\"reset_clocks=%d\", reset_clocks)) reset_clocks = {args.reset_clocks};\n")
    v.append("        void'($urandom(seed));\n")
    v.append("        compared = 0;\n        mismatches = 0;\n")
    v.append("\n        // RTL port widths against the netlist, no clock is run on a difference\n")
    for _, name, width in port_list:
        v.append(f"        if ($bits(rtl.{name}) != {width}) begin\n")
        v.append(f"            $display(\"gls_compare: FAIL {args.top} port {name} has %0d bits in the RTL and {width} in the netlist\", $bits(rtl.{name}));\n")
        v.append("            clocks = 0;\n        end\n")
    for _, name, _ in outputs:
        v.append(f"        toggles_{name} = 0;\n        errors_{name} = 0;\n")
        v.append(f"        first_{name} = -1;\n        final_{name} = -1;\n")
    v.append("\n        // inputs change half a period before the rising edge, outputs are compared just before it\n")
    v.append("        for (clock = 0; clock < clocks; clock = clock + 1) begin\n")
    v.append("            rst_n = clock >= reset_clocks;\n")
    for _, name, width in inputs:
        if name in table and table[name][0] == "weight":
            _, a, b, _, _ = table[name]
            v.append(f"            {name} = ($urandom % {b}) < {a};\n")
        elif name in table and table[name][0] == "toggle":
            v.append(f"            {name} = {width}'(clock % 2);\n")
        elif name in table and table[name][0] == "count":
            v.append(f"            {name} = {width}'(clock - reset_clocks);\n")
        elif name in table and table[name][0] == "constant":
            v.append(f"            {name} = {width}'h{table[name][1]:X};\n")
        elif name in table:
            v.append(f"            {name} = {width}'({random_value(width)}) & {width}'h{table[name][1]:X};\n")
        else:
            v.append(f"            {name} = {width}'({random_value(width)});\n")
        if name in table and table[name][3] > 0:
            v.append(f"            if (clock < {table[name][3]}) {name} = {width}'h{table[name][4]:X};\n")
    v.append("            #4;\n")
    v.append(f"            if (clock >= {first_check}) check;\n")
    v.append("            #1 clk = 1'b1;\n            #5 clk = 1'b0;\n        end\n\n")
    for _, name, width in outputs:
        v.append(f"        $display(\"toggles {name} %0d mismatches %0d first %0d last %0d\", toggles_{name}, errors_{name}, first_{name}, final_{name});\n")
    v.append(f"        $display(\"gls_compare: %s {args.top} seed=%0d clocks=%0d compared=%0d mismatches=%0d\",\n")
    v.append("                 mismatches == 0 && compared > 0 ? \"PASS\" : \"FAIL\", seed, clocks, compared, mismatches);\n")
    v.append("        $finish;\n    end\n\nendmodule\n")

    with open(args.out, "w") as out:
        out.write("".join(v))
    print(f"gls_bench: compare bench for {args.top}, {len(inputs)} inputs, {len(outputs)} outputs")


# ----------------------------------------------------------------------------
# X-start reset bench
# ----------------------------------------------------------------------------

def reset(args):
    port_list = ports(read(args.netlist), args.top)
    inputs = [p for p in port_list if p[0] == "input" and p[1] not in ("clk", "rst_n")]
    outputs = [p for p in port_list if p[0] == "output"]
    names = {p[1] for p in outputs}
    known = set(args.known.split(",")) if args.known else set()
    low = set(args.low.split(",")) if args.low else set()
    high = set(args.high_after.split(",")) if args.high_after else set()
    for group in (known, low, high):
        if group - names:
            fail(f"not an output of {args.top}: {sorted(group - names)}")
    if not known:
        known = set(names)
    known |= low | high

    # A unit without rst_n must be known once the reset time has pushed
    # known inputs through it.
    if "rst_n" not in {p[1] for p in port_list if p[0] == "input"}:
        if low or high:
            fail(f"{args.top} has no rst_n, so no output can be checked through the reset")
        args.stated = max(args.stated, args.reset_clocks)

    v = []
    v.append("`timescale 1ns / 1ps\n\nmodule gls_reset_tb;\n\n")
    v.append("    reg clk;\n    reg rst_n;\n")
    for _, name, width in inputs:
        v.append(f"    reg [{width - 1}:0] {name};\n")
    for _, name, width in outputs:
        v.append(f"    wire [{width - 1}:0] {name};\n    integer first_{name};\n")
    v.append("\n    integer seed;\n    integer clock;\n    integer edges_low;\n    integer errors;\n\n")

    v.append(f"    {args.top} gate (\n")
    v.append(",\n".join(f"        .{name}({name})" for _, name, _ in port_list) + "\n    );\n\n")

    v.append("    task sample;\n        begin\n")
    for _, name, width in outputs:
        v.append(f"            if (first_{name} < 0 && ^{name} !== 1'bx) first_{name} = clock;\n")
        v.append(f"            if (^{name} === 1'bx) first_{name} = -1;\n")
        if name in known:
            v.append(f"            if (edges_low >= {args.stated} && ^{name} === 1'bx) begin\n")
            v.append("                errors = errors + 1;\n")
            v.append(f"                $display(\"unknown clock %0d {name} %b\", clock, {name});\n")
            v.append("            end\n")
        if name in low:
            v.append(f"            if (edges_low >= {args.stated} && clock <= {args.reset_clocks} && {name} !== {width}'d0) begin\n")
            v.append("                errors = errors + 1;\n")
            v.append(f"                $display(\"not low in reset clock %0d {name} %b\", clock, {name});\n")
            v.append("            end\n")
        if name in high:
            v.append(f"            if (clock == {args.reset_clocks} + 1 && {name} !== {{{width}{{1'b1}}}}) begin\n")
            v.append("                errors = errors + 1;\n")
            v.append(f"                $display(\"not high after reset clock %0d {name} %b\", clock, {name});\n")
            v.append("            end\n")
    v.append("        end\n    endtask\n\n")

    v.append("    initial begin\n")
    v.append("        if (!$value$plusargs(\"seed=%d\", seed)) seed = 1;\n")
    v.append("        errors = 0;\n        edges_low = 0;\n        clk = 1'b0;\n        rst_n = 1'b0;\n")
    for _, name, _ in outputs:
        v.append(f"        first_{name} = -1;\n")
    v.append("\n        // known inputs from time 0, state left at X\n")
    v.append(f"        for (clock = 0; clock < {args.reset_clocks + args.after_clocks}; clock = clock + 1) begin\n")
    v.append(f"            rst_n = clock >= {args.reset_clocks};\n")
    for _, name, width in inputs:
        words = (width + 31) // 32
        value = "$random(seed)" if words == 1 else "{" + ", ".join(["$random(seed)"] * words) + "}"
        v.append(f"            {name} = {value};\n")
    v.append("            #4 sample;\n")
    v.append("            #1 clk = 1'b1;\n")
    v.append("            if (rst_n === 1'b0) edges_low = edges_low + 1;\n")
    v.append("            #5 clk = 1'b0;\n        end\n\n")
    for _, name, _ in outputs:
        role = "control" if name in known else "data"
        v.append(f"        $display(\"known {role} {name} from clock %0d\", first_{name});\n")
    v.append(f"        $display(\"gls_reset: %s {args.top} reset_clocks={args.reset_clocks} stated_edges={args.stated} errors=%0d\",\n")
    v.append("                 errors == 0 ? \"PASS\" : \"FAIL\", errors);\n")
    v.append("        $finish;\n    end\n\nendmodule\n")

    with open(args.out, "w") as out:
        out.write("".join(v))
    print(f"gls_bench: reset bench for {args.top}, {len(known)} control outputs of {len(outputs)}")


# ----------------------------------------------------------------------------
# Command line
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)

    p = sub.add_parser("rename")
    p.add_argument("netlist")
    p.add_argument("top")
    p.add_argument("out")
    p.add_argument("--prefix", default="gate_")
    p.set_defaults(run=rename)

    p = sub.add_parser("extract")
    p.add_argument("netlist")
    p.add_argument("top")
    p.add_argument("out")
    p.set_defaults(run=extract)

    p = sub.add_parser("plain")
    p.add_argument("netlist")
    p.add_argument("top")
    p.add_argument("folder")
    p.add_argument("--vlt", required=True)
    p.add_argument("--hier-block", action="append")
    p.set_defaults(run=plain)

    p = sub.add_parser("compare")
    p.add_argument("netlist")
    p.add_argument("top")
    p.add_argument("out")
    p.add_argument("--gate-top", required=True)
    p.add_argument("--clocks", type=int, default=20000)
    p.add_argument("--reset-clocks", type=int, default=16)
    p.add_argument("--stimulus", action="append")
    p.add_argument("--qualify", action="append")
    p.add_argument("--param", action="append")
    p.set_defaults(run=compare)

    p = sub.add_parser("reset")
    p.add_argument("netlist")
    p.add_argument("top")
    p.add_argument("out")
    p.add_argument("--known", default="")
    p.add_argument("--low", default="")
    p.add_argument("--high-after", default="")
    p.add_argument("--stated", type=int, default=1)
    p.add_argument("--reset-clocks", type=int, default=8)
    p.add_argument("--after-clocks", type=int, default=8)
    p.set_defaults(run=reset)

    args = parser.parse_args()
    args.run(args)


if __name__ == "__main__":
    main()
