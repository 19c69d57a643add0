#!/usr/bin/env python3
# ============================================================================
# gls_bench.py : Reset testbench for a flat gate-level netlist
# ============================================================================
# Usage: syn/gls_bench.py TOP FLAT_NETLIST SEQ_MODELS OUT_DIR RESET_CYCLES
import re
import sys

# Port values at reset (Julier-VPU Interface, section 9.1). A unit that
# drives none of the listed ports is checked on its flip-flops alone.
IN_RESET = {
    "jv_part_ctrl": {"tile_pwr_req_o": 0},
    "jv_sys_port": {
        "s_axil_awready": 0,
        "s_axil_wready": 0,
        "s_axil_arready": 0,
        "s_axil_bvalid": 0,
        "s_axil_rvalid": 0,
        "m_axi_awvalid": 0,
        "m_axi_wvalid": 0,
        "m_axi_arvalid": 0,
        "m_axi_rready": 0,
        "m_axi_bready": 0,
        "irq_o": 0,
    },
}
OUT_OF_RESET = {
    "jv_sys_port": {"m_axi_rready": 1, "m_axi_bready": 1},
}

CLOCKS = ("clk_i", "clk")
RESETS = ("rst_ni",)
IDLE_CYCLES = 16

top, flat_path, seq_path, out_dir, reset_cycles = sys.argv[1:6]
reset_cycles = int(reset_cycles)


def fail(reason):
    print(f"gls {top}: FAIL, {reason}")
    sys.exit(1)


# Storage cells and their output pin, from the first port of each model
storage = {}
for name, first in re.findall(r"^module\s+(\w+)\s*\(\s*(\w+)", open(seq_path).read(), re.M):
    if not name.startswith("ICG"):
        storage[name] = first
if not storage:
    fail(f"no storage cell found in {seq_path}")

# ============================================================================
# Top ports and storage instances
# ============================================================================
NAME = r"(\\\S+\s|\w+)"
port_re = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?" + NAME + r"\s*;")
inst_re = re.compile(r"^(\s*)(\w+)\s+" + NAME + r"\s*\(\s*$")

ports = []
flops = []
lines = []
modules = 0
in_top = False
for line in open(flat_path):
    if line.startswith("module "):
        modules += 1
        in_top = re.match(r"module\s+" + NAME, line).group(1).strip() == top
    elif in_top:
        port = port_re.match(line)
        if port:
            direction, msb, lsb, name = port.groups()
            width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
            ports.append((direction, name.strip(), width))
        inst = inst_re.match(line)
        if inst and inst.group(2) in storage:
            indent, cell, name = inst.groups()
            name = name.strip()
            flops.append((name, cell))
            line = f"{indent}{cell} gls_ff_{len(flops) - 1} (\n"
    lines.append(line)

if modules != 1:
    fail(f"{modules} modules in the flat netlist")
if not ports:
    fail(f"module {top} not found in {flat_path}")
if not flops:
    fail("no flip-flop in the netlist")
names = [name for _, name, _ in ports]
clock = next((name for name in CLOCKS if name in names), None)
reset = next((name for name in RESETS if name in names), None)
if clock is None or reset is None:
    fail("no clock or reset port")
if any(direction == "inout" for direction, _, _ in ports):
    fail("inout port")
for table in (IN_RESET, OUT_OF_RESET):
    for port in table.get(top, {}):
        if port not in names:
            fail(f"port {port} not in the netlist")

with open(f"{out_dir}/netlist.v", "w") as netlist:
    netlist.writelines(lines)
with open(f"{out_dir}/flops.txt", "w") as listing:
    for index, (name, cell) in enumerate(flops):
        listing.write(f"gls_ff_{index} {cell} {name}\n")


def escaped(name):
    return f"{name} " if name.startswith("\\") else name


# ============================================================================
# Testbench
# ============================================================================
count = len(flops)
signals = {}
declarations = []
for index, (direction, name, width) in enumerate(ports):
    if name in (clock, reset):
        continue
    kind = "reg" if direction == "input" else "wire"
    signals[name] = f"{'in' if direction == 'input' else 'out'}_{index}"
    declarations.append(f"  {kind} [{width - 1}:0] {signals[name]};")

connections = [f"      .{escaped(clock)}(clk)", f"      .{escaped(reset)}(rst_n)"]
connections += [f"      .{escaped(name)}({signal})" for name, signal in signals.items()]

taps = [f"  assign flop_q[{index}] = dut.gls_ff_{index}.{storage[cell]};"
        for index, (_, cell) in enumerate(flops)]


def port_checks(task, table, phase):
    text = [f"  task {task};", "    begin"]
    for name, value in table.get(top, {}).items():
        signal = signals[name]
        text += [f"      if ({signal} !== {value}) begin",
                 "        port_errors = port_errors + 1;",
                 f'        $display("{name} is %b {phase}, expected {value}", {signal});',
                 "      end"]
    return text + ["    end", "  endtask"]


inputs = [signal for signal in signals.values() if signal.startswith("in_")]
in_reset_count = len(IN_RESET.get(top, {}))
out_count = len(OUT_OF_RESET.get(top, {}))
nl = "\n"

text = f"""// ============================================================================
// gls_tb.v : Gate-level reset check of {top}
// ============================================================================
`timescale 1ns / 10ps

module gls_tb;

  localparam integer FLOPS = {count};

  reg clk;
  reg rst_n;
  integer cycle;
  integer index;
  integer port_errors;
  integer unknown;
  integer listing;
  integer lost;
  reg [FLOPS-1:0] known;
  wire [FLOPS-1:0] flop_q;

{nl.join(declarations)}

  {top} dut (
{("," + nl).join(connections)}
  );

{nl.join(taps)}

  // Every unknown flip-flop goes to the listing
  task check_flops;
    begin
      unknown = 0;
      listing = $fopen("{out_dir}/unknown.txt", "w");
      for (index = 0; index < FLOPS; index = index + 1) begin
        known[index] = flop_q[index] === 1'b0 || flop_q[index] === 1'b1;
        if (!known[index]) begin
          unknown = unknown + 1;
          $fdisplay(listing, "gls_ff_%0d", index);
        end
      end
      $fclose(listing);
    end
  endtask

  // Known flip-flops that an unknown one has reached since
  task check_lost;
    begin
      lost = 0;
      listing = $fopen("{out_dir}/lost.txt", "w");
      for (index = 0; index < FLOPS; index = index + 1) begin
        if (known[index] && flop_q[index] !== 1'b0 && flop_q[index] !== 1'b1) begin
          lost = lost + 1;
          $fdisplay(listing, "gls_ff_%0d", index);
        end
      end
      $fclose(listing);
    end
  endtask

{nl.join(port_checks("check_in_reset", IN_RESET, "in reset"))}

{nl.join(port_checks("check_out_of_reset", OUT_OF_RESET, "out of reset"))}

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // Inputs idle at zero, changed on the falling edge only
  initial begin
    port_errors = 0;
    rst_n = 1'b0;
{nl.join(f"    {signal} = 0;" for signal in inputs)}

    for (cycle = 0; cycle < {reset_cycles}; cycle = cycle + 1) begin
      @(negedge clk);
      check_in_reset;
    end
    check_flops;

    rst_n = 1'b1;
    for (cycle = 0; cycle < {IDLE_CYCLES}; cycle = cycle + 1) begin
      @(negedge clk);
      check_out_of_reset;
    end
    check_lost;

    $display("flip-flops: {count}, unknown after {reset_cycles} reset cycles: %0d", unknown);
    $display("known after reset, unknown {IDLE_CYCLES} idle cycles later: %0d", lost);
    $display("port checks: {in_reset_count} in reset, {out_count} out of reset, %0d errors", port_errors);
    if (unknown + lost + port_errors == 0) begin
      $display("gls {top}: PASS, every flip-flop known after {reset_cycles} reset cycles");
    end else begin
      $display("gls {top}: FAIL, %0d of {count} flip-flops unknown after {reset_cycles} reset cycles, %0d lost later, %0d port errors",
               unknown, lost, port_errors);
    end
    $finish;
  end

endmodule
"""

with open(f"{out_dir}/gls_tb.v", "w") as bench:
    bench.write(text)
print(f"gls {top}: {count} flip-flops, {len(ports)} ports")
