#!/usr/bin/env python3
"""Prove a mutated module's next-state logic equal to the original's."""
import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))

# Cut every register into an input with its present value and an output with its next value
PREPARE = """\
read_slang --ignore-assertions --unroll-limit=65536 {files} --top {top}
hierarchy -top {top}
proc
flatten
hierarchy -top {top}
memory_map
opt_clean
expose -dff -cut
opt_clean
select -assert-none {flops} %co:+[Q] {flops} %d o:* %d
async2sync
techmap -map {next_map} t:$dff
select -assert-none {flops}
rename {top} {side}
tee -q -o {ports} portlist {side}
write_rtlil {rtlil}
design -reset
"""

MITER = """\
read_rtlil {gold}
read_rtlil {gate}
miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter
hierarchy -top miter
opt -fast
sat -verify -enable_undef -set-def-inputs -prove trigger 0 miter
"""

PRODUCT_READ = """\
read_rtlil {gold}
read_rtlil {gate}
read_slang {packages} {relation} --top {relation_top}
read_verilog {product}
hierarchy -top product
flatten
opt -fast
"""

PRODUCT = PRODUCT_READ + """\
sat -verify -enable_undef -set-def-inputs -set present_holds 1 -prove next_holds 1 product
sat -enable_undef -set-def-inputs -set present_holds 1 product
"""


FLOPS = "t:$*dff* t:$dlatch* %u"

# Once every register is cut, its flop carries the next value to an output, so the
# flop is replaced by a wire and one step of combinational logic is proved.
NEXT_MAP = """\
(* techmap_celltype = "$dff" *)
module next_value (CLK, D, Q);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1;
  input CLK;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;
  assign Q = D;
endmodule
"""


# ABC proves the larger pairs much faster than Yosys's SAT solver, but on two-valued
# logic, so every undefined value is first made zero in both copies alike
PRODUCT_AIGER = PRODUCT_READ + """\
setundef -zero
techmap
opt -fast
aigmap
opt_clean
select -assert-none t:$anyseq t:$anyconst %u
write_aiger -map {aiger}.map {aiger}.aig
"""


def run_abc(aiger, output):
    """Decide whether one output of the AIGER file can be one."""
    index = None
    for line in open(f"{aiger}.map"):
        fields = line.split()
        if fields[0] == "output" and fields[3] == output:
            index = int(fields[1])
    if index is None:
        return "missing"
    result = subprocess.run(["yosys-abc", "-c", f"read_aiger {aiger}.aig; strash; cone -O {index} -R 1; "
                             "strash; iprove"], capture_output=True, text=True)
    text = result.stdout + result.stderr
    if result.returncode != 0:
        return "error"
    if re.search(r"^UNSATISFIABLE", text, re.MULTILINE):
        return "never"
    if re.search(r"^SATISFIABLE", text, re.MULTILINE):
        return "possible"
    return "undecided"


def read_files(root, top):
    names = []
    for list_file in ("plw.f", "plw_macros.f"):
        names += [line.split("#")[0].strip() for line in open(os.path.join(root, "rtl", list_file))]
    files = [os.path.join(root, name) for name in names if name]
    # A pair of units is wrapped by a harness module that is never mutated
    harness = os.path.join(HERE, "formal", f"{top}.sv")
    if os.path.exists(harness):
        files.append(harness)
    return files


def read_ports(path):
    ports = {}
    for line in open(path):
        match = re.match(r"^(input|output)\s+\[(\d+):0\]\s+(\S+)$", line.strip())
        if match:
            ports[match.group(3)] = (match.group(1), int(match.group(2)) + 1)
    return ports


def escape(name):
    return f"\\{name} "


def product_module(ports, relation_top, relation_ports):
    """Write the two copies on shared inputs, with the relation over the registers it names."""
    for port, (_, width) in relation_ports.items():
        if port != "holds":
            register = port.split("__", 1)[1].replace("__", ".")
            if ports.get(register, (None, 0))[1] != width:
                raise SystemExit(f"relation port {port} does not match a register of the module in width")
    relaxed = {name.split("__", 1)[1].replace("__", ".") for name in relation_ports
               if name.startswith(("gold__", "gate__"))}
    for register in relaxed:
        if register not in ports or f"{register}.i" not in ports:
            raise SystemExit(f"the relation names {register}, which is no register of the module")
    lines = []
    inputs = []
    connect = {"gold": [], "gate": []}
    compare = []
    for index, (name, (direction, width)) in enumerate(sorted(ports.items())):
        if direction == "input":
            if name.endswith(".i") and name[:-2] in relaxed:
                for side in ("gold", "gate"):
                    lines.append(f"  input [{width - 1}:0] {side}_p{index};")
                    inputs.append(f"{side}_p{index}")
                    connect[side].append(f"    .{escape(name)}({side}_p{index})")
            else:
                lines.append(f"  input [{width - 1}:0] p{index};")
                inputs.append(f"p{index}")
                for side in ("gold", "gate"):
                    connect[side].append(f"    .{escape(name)}(p{index})")
        else:
            for side in ("gold", "gate"):
                lines.append(f"  wire [{width - 1}:0] {side}_p{index};")
                connect[side].append(f"    .{escape(name)}({side}_p{index})")
            if name not in relaxed:
                compare.append(f"p{index}")
    for side in ("gold", "gate"):
        lines.append(f"  {side} u_{side} (")
        lines.append(",\n".join(connect[side]))
        lines.append("  );")

    # Relate present values by assumption and next values by proof
    index_of = {name: index for index, name in enumerate(sorted(ports))}
    for instance, suffix in (("u_present", ".i"), ("u_next", "")):
        bindings = []
        for port in relation_ports:
            if port == "holds":
                continue
            side, register = port.split("__", 1)
            register = register.replace("__", ".")
            net = index_of[register + suffix]
            source = "gold" if side == "both" else side
            shared = side == "both" and suffix == ".i"
            bindings.append(f"    .{port}({'' if shared else source + '_'}p{net})")
        lines.append(f"  wire {instance}_holds;")
        lines.append(f"  {relation_top} {instance} (")
        lines.append(",\n".join(bindings + [f"    .holds({instance}_holds)"]))
        lines.append("  );")
    same = " &&\n    ".join(["u_next_holds"] + [f"(gold_{net} === gate_{net})" for net in compare])
    lines.append("  output present_holds;")
    lines.append("  output next_holds;")
    lines.append("  output violation;")
    lines.append("  assign present_holds = u_present_holds;")
    lines.append(f"  assign next_holds = {same};")
    lines.append("  assign violation = present_holds && !next_holds;")
    lines.append("endmodule")
    lines.insert(0, f"module product ({', '.join(inputs + ['present_holds', 'next_holds', 'violation'])});")
    return "\n".join(lines) + "\n", len(compare), len(relaxed)


def run_yosys(script_path, text, log):
    with open(script_path, "w") as handle:
        handle.write(text)
    result = subprocess.run(["yosys", "-q", "-l", log, script_path], capture_output=True, text=True)
    output = open(log).read() if os.path.exists(log) else ""
    return result.returncode, output + result.stdout + result.stderr


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--gold", required=True, help="tree with the original RTL")
    parser.add_argument("--gate", required=True, help="tree with the mutated RTL")
    parser.add_argument("--top", required=True, help="module compared")
    parser.add_argument("--relation", help="module relating the registers that may differ, with :abc to prove "
                        "it with ABC")
    parser.add_argument("--workdir", required=True)
    args = parser.parse_args()

    os.makedirs(args.workdir, exist_ok=True)
    work = os.path.abspath(args.workdir)
    print(f"== next-state logic of {args.top}, gold {args.gold}, gate {args.gate}", flush=True)

    # Cut the registers of both copies
    next_map = os.path.join(work, "next_value.v")
    with open(next_map, "w") as handle:
        handle.write(NEXT_MAP)
    script = ""
    for side, root in (("gold", args.gold), ("gate", args.gate)):
        script += PREPARE.format(files=" ".join(read_files(os.path.abspath(root), args.top)), top=args.top,
                                 flops=FLOPS, next_map=next_map,
                                 side=side, ports=os.path.join(work, f"{side}.ports"),
                                 rtlil=os.path.join(work, f"{side}.il"))
    status, text = run_yosys(os.path.join(work, "prepare.ys"), script, os.path.join(work, "prepare.log"))
    if status != 0:
        print("\n".join(line for line in text.splitlines() if "ERROR" in line) or text[-600:])
        print("not shown equal")
        return 1
    ports = read_ports(os.path.join(work, "gold.ports"))
    print(f"{sum(1 for name in ports if name.endswith('.i'))} registers cut", flush=True)

    files = {"gold": os.path.join(work, "gold.il"), "gate": os.path.join(work, "gate.il")}
    engine = "sat"
    if not args.relation:
        script = MITER.format(**files)
    else:
        args.relation, _, engine = args.relation.partition(":")
        engine = engine or "sat"
        relation = os.path.join(HERE, "formal", f"{args.relation}.sv")
        names = [line.split("#")[0].strip() for line in open(os.path.join(args.gold, "rtl", "plw.f"))]
        packages = " ".join(os.path.join(os.path.abspath(args.gold), name)
                            for name in names if name.endswith("_pkg.sv"))
        status, text = run_yosys(os.path.join(work, "relation.ys"),
                                 f"read_slang {packages} {relation} --top {args.relation}\n"
                                 f"tee -q -o {work}/relation.ports portlist {args.relation}\n",
                                 os.path.join(work, "relation.log"))
        if status != 0:
            print(text[-600:])
            print("not shown equal")
            return 1
        relation_ports = dict(read_ports(os.path.join(work, "relation.ports")))
        module, compared, relaxed = product_module(ports, args.relation, relation_ports)
        with open(os.path.join(work, "product.v"), "w") as handle:
            handle.write(module)
        print(f"{compared} next values and outputs compared, {relaxed} registers related by {args.relation}",
              flush=True)
        template = PRODUCT_AIGER if engine == "abc" else PRODUCT
        script = template.format(packages=packages, relation=relation, relation_top=args.relation,
                                 product=os.path.join(work, "product.v"), aiger=os.path.join(work, "product"),
                                 **files)

    # Prove; only an exhausted search counts
    status, text = run_yosys(os.path.join(work, "prove.ys"), script, os.path.join(work, "prove.log"))
    for line in text.splitlines():
        if "Solving problem" in line or "SAT proof finished" in line or "SAT solving finished" in line \
                or "ERROR" in line:
            print(line.strip())
    if engine == "abc":
        violation = run_abc(os.path.join(work, "product"), "violation") if status == 0 else "error"
        print(f"ABC: a state that meets the relation and breaks it or an output next: {violation}")
        proven = violation == "never"
        if proven:
            # A relation that no state meets would prove anything
            met = run_abc(os.path.join(work, "product"), "present_holds")
            print(f"ABC: a state that meets the relation: {met}")
            proven = met == "possible"
    else:
        proven = status == 0 and "SAT proof finished - no model found: SUCCESS!" in text
        # A relation that no state meets would prove anything
        if proven and args.relation and "SAT solving finished - model found" not in text:
            print(f"no state meets {args.relation}")
            proven = False
    print("same next-state logic" if proven else "not shown equal")
    return 0 if proven else 1


if __name__ == "__main__":
    sys.exit(main())
