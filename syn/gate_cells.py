#!/usr/bin/env python3

import os
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gate_netlist  # noqa: E402

STEPS = 4000


def used_cells(netlist, cells):
    names = set()
    with open(netlist) as source:
        for line in source:
            instance = gate_netlist.INSTANCE.match(line)
            if instance and instance.group(1) in cells:
                names.add(instance.group(1))
    return sorted(names)


def rewrite_models(names, cells):
    """Each cell as the rewrite renders it, with its pins as nets."""
    modules = []
    for name in names:
        cell = cells[name]
        pins = cell["inputs"] + list(cell["outputs"])
        ports = [f"input {pin}" for pin in cell["inputs"]]
        ports += [f"output {pin}" for pin in cell["outputs"]]
        body = gate_netlist.cell_lines(cell, {pin: pin for pin in pins}, "state_q", {})
        modules.append(f"module rewrite_{name} ({', '.join(ports)});\n" + "\n".join(body) +
                       "\nendmodule\n")
    return "\n".join(modules)


def bench(names, cells):
    """Random stimulus on both models of every cell. The clock moves a step after the other
    inputs, and at most one of two asynchronous controls is active, so neither model races."""
    lines = ["module tb_gate_cells;", "  integer step, errors = 0;"]
    for name in names:
        cell = cells[name]
        for pin in cell["inputs"]:
            lines.append(f"  reg {name}__{pin};")
        for pin in cell["outputs"]:
            lines.append(f"  wire {name}__rewrite_{pin}, {name}__yosys_{pin};")
        for model in ("rewrite", "yosys"):
            connections = [f".{pin}({name}__{pin})" for pin in cell["inputs"]]
            connections += [f".{pin}({name}__{model}_{pin})" for pin in cell["outputs"]]
            module = f"rewrite_{name}" if model == "rewrite" else name
            lines.append(f"  {module} {model}_{name} ({', '.join(connections)});")

    lines += ["  initial begin", f"    for (step = 0; step < {STEPS}; step = step + 1) begin"]
    for name in names:
        inputs = cells[name]["inputs"]
        for pin in inputs:
            if pin != "CLK":
                lines.append(f"      {name}__{pin} = $random;")
        if "SETN" in inputs and "RESETN" in inputs:
            lines.append(f"      if (!{name}__SETN) {name}__RESETN = 1;")
    lines.append("      #1;")
    for name in names:
        if "CLK" in cells[name]["inputs"]:
            lines.append(f"      {name}__CLK = $random;")
    lines.append("      #1;")
    for name in names:
        for pin in cells[name]["outputs"]:
            lines.append(f"      if (step > 4 && {name}__rewrite_{pin} !== {name}__yosys_{pin}) begin")
            lines.append("        errors = errors + 1;")
            lines.append(f"        $display(\"{name} {pin} step %0d rewrite %b yosys %b\", step,"
                         f" {name}__rewrite_{pin}, {name}__yosys_{pin});")
            lines.append("      end")
    lines += ["    end",
              f"    $display(\"{len(names)} cells, %0d mismatches\", errors);",
              "    if (errors == 0) $display(\"PASS\");",
              "    $finish;", "  end", "endmodule"]
    return "\n".join(lines) + "\n"


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: gate_cells.py NETLIST FOLDER LIBERTY...")
    netlist, folder, libraries = sys.argv[1], sys.argv[2], sys.argv[3:]
    cells = {}
    for path in libraries:
        gate_netlist.read_liberty(path, cells)
    names = used_cells(netlist, cells)
    if not names:
        sys.exit(f"no standard cells found in {netlist}")
    os.makedirs(folder, exist_ok=True)

    # MODELS
    with open(os.path.join(folder, "rewrite_cells.v"), "w") as out:
        out.write(rewrite_models(names, cells))
    with open(os.path.join(folder, "tb_gate_cells.v"), "w") as out:
        out.write(bench(names, cells))
    # Yosys reads the compressed files only through a plain copy.
    plain = []
    for path in libraries:
        copy = os.path.join(folder, os.path.basename(path).removesuffix(".gz"))
        with open(copy, "wb") as out:
            subprocess.run(["zcat", "-f", path], stdout=out, check=True)
        plain.append(copy)
    script = (f"read_liberty -ignore_miss_func -ignore_miss_dir -ignore_miss_data_latch "
              f"{' '.join(plain)}; select {' '.join(names)}; "
              f"write_verilog -noattr -selected {os.path.join(folder, 'yosys_cells.v')}")
    subprocess.run(["yosys", "-q", "-p", script], check=True)

    # RUN
    binary = os.path.join(folder, "gate_cells.vvp")
    subprocess.run(["iverilog", "-g2012", "-o", binary, "-s", "tb_gate_cells",
                    *(os.path.join(folder, f) for f in
                      ("tb_gate_cells.v", "rewrite_cells.v", "yosys_cells.v"))], check=True)
    result = subprocess.run(["vvp", "-n", binary], capture_output=True, text=True)
    print(result.stdout, end="")
    if result.returncode != 0 or "PASS" not in result.stdout.splitlines():
        sys.exit(1)


if __name__ == "__main__":
    main()
