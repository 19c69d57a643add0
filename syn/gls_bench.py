#!/usr/bin/env python3
# ============================================================================
# gls_bench.py : Reset testbench for a flat gate-level netlist
# ============================================================================
# Usage: syn/gls_bench.py TOP FLAT_NETLIST SEQ_MODELS OUT_DIR RESET_CYCLES
import re
import sys

# Every valid, ready and credit output is low in reset (Julier-VPU
# Interface, section 9.1, Julier-VPU Architecture, section 10, and the unit
# datasheets). The tables add the other ports defined at reset.
IN_RESET = {
    "jv_part_ctrl": {"tile_pwr_req_o": 0},
    "jv_sys_port": {"irq_o": 0},
}
OUT_OF_RESET = {
    "jv_sys_port": {"m_axi_rready": 1, "m_axi_bready": 1},
}
HANDSHAKE = re.compile(r"(^|\.)((req|rsp)_)?(valid|ready|credit)(_o)?$|^(m_axi|s_axil)_[a-z]+(valid|ready)$")

# Yosys keeps the internal cell type at the end of a flip-flop's name. A
# reset on an active-low signal that takes priority over the enable (SDFF,
# SDFFE with PN) comes from rst_ni and must fix the next state in reset.
# SDFFE and SDFF with an active-high reset also come from a load of a
# constant under a data condition, so they count as reset only when random
# states and inputs leave their next state fixed in reset. SDFFCE applies
# its value only while enabled and is not a reset.
REQUIRED_TYPE = re.compile(r"\$_(SDFFE?_[NP]N[01][NP]?|DFFE?_[NP]N[01][NP]?)_$")
RESET_TYPE = re.compile(r"\$_(SDFFE?_[NP]{2}[01][NP]?|DFFE?_[NP]{2}[01][NP]?|DFFSRE?_[NP]{3,4})_$")
FREE_TYPE = re.compile(r"\$_(DFF_[NP]|DFFE_[NP]{2}|SDFFCE_[NP]{2}[01][NP])_$")

CLOCKS = ("clk_i", "clk")
RESETS = ("rst_ni",)
IDLE_CYCLES = 16
TRIALS = 32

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
            if REQUIRED_TYPE.search(name):
                kind = "required"
            elif RESET_TYPE.search(name):
                kind = "reset"
            elif FREE_TYPE.search(name):
                kind = "free"
            else:
                kind = "unnamed"
            flops.append((name, cell, kind))
            line = f"{indent}{cell} gls_ff_{len(flops) - 1} (\n"
    lines.append(line)

if modules != 1:
    fail(f"{modules} modules in the flat netlist")
if not ports:
    fail(f"module {top} not found in {flat_path}")
if not flops:
    fail("no flip-flop in the netlist")
others = sorted({cell for _, cell, _ in flops} - {"DFFHQx4_ASAP7_75t_R"})
if others:
    fail(f"no settable model for {', '.join(others)}")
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
kinds = {kind: sum(1 for flop in flops if flop[2] == kind) for kind in ("required", "reset", "free", "unnamed")}
if kinds["required"] == 0:
    fail("no flip-flop with an active-low reset type in the netlist")

with open(f"{out_dir}/netlist.v", "w") as netlist:
    netlist.writelines(lines)
with open(f"{out_dir}/flops.txt", "w") as listing:
    for index, (name, cell, kind) in enumerate(flops):
        listing.write(f"gls_ff_{index} {name} {kind}\n")


def escaped(name):
    return f"{name} " if name.startswith("\\") else name


# ============================================================================
# Testbench
# ============================================================================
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

# Ports defined at reset
in_reset = {name: 0 for direction, name, width in ports
            if direction == "output" and HANDSHAKE.search(name)}
in_reset.update(IN_RESET.get(top, {}))
out_of_reset = OUT_OF_RESET.get(top, {})

count = len(flops)
typed = "".join("1" if flop[2] in ("required", "reset") else "0" for flop in reversed(flops))
required = "".join("1" if flop[2] == "required" else "0" for flop in reversed(flops))
taps = []
for index, (_, cell, _) in enumerate(flops):
    pin = storage[cell]
    taps += [f"  assign flop_q[{index}] = dut.gls_ff_{index}.{pin};",
             f"  assign flop_d[{index}] = dut.gls_ff_{index}.D;"]
loads = [f"    dut.gls_ff_{index}.Q = trial_q[{index}];" for index in range(count)]
clears = [f"    dut.gls_ff_{index}.Q = 1'bx;" for index in range(count)]


def port_task(task, values, known_only):
    text = [f"  task {task};", "    begin"]
    for name in sorted(values):
        signal = signals[name]
        value = values[name]
        bad = f"^{signal} === 1'bx" if known_only and name not in out_of_reset else f"{signal} !== {value}"
        text += [f"      if ({bad}) begin",
                 "        port_errors = port_errors + 1;",
                 f"        if (!shown_{signal}) begin",
                 f'          $display("{name.lstrip(chr(92))} is %b in cycle %0d of {task[6:]}", {signal}, cycle);',
                 f"          shown_{signal} = 1'b1;",
                 "        end",
                 "      end"]
    return text + ["    end", "  endtask"]


idle_values = dict(in_reset)
idle_values.update(out_of_reset)
inputs = [(signal, width) for (direction, name, width) in ports
          for signal in [signals.get(name)] if signal and direction == "input"]
nl = "\n"

text = f"""// ============================================================================
// gls_tb.v : Gate-level reset check of {top}
// ============================================================================
`timescale 1ns / 10ps

module gls_tb;

  localparam integer FLOPS = {count};
  localparam integer TRIALS = {TRIALS};

  reg clk;
  reg rst_n;
  integer cycle;
  integer index;
  integer trial;
  integer port_errors;
  integer reset_count;
  integer unknown;
  integer lost;
  integer free_unknown;
  integer free_end;
  integer typed_free;
  integer unfixed;
  integer untyped_fixed;
  integer listing;
{nl.join(f"  reg shown_{signals[name]} = 1'b0;" for name in sorted(set(in_reset) | set(out_of_reset)))}
  reg [FLOPS-1:0] typed = {count}'b{typed};
  reg [FLOPS-1:0] required = {count}'b{required};
  reg [FLOPS-1:0] is_reset;
  reg [FLOPS-1:0] first_d;
  reg [FLOPS-1:0] moved;
  reg [FLOPS-1:0] trial_q;
  reg [FLOPS-1:0] gone;
  wire [FLOPS-1:0] flop_q;
  wire [FLOPS-1:0] flop_d;

{nl.join(declarations)}

  {top} dut (
{("," + nl).join(connections)}
  );

{nl.join(taps)}

  function known;
    input value;
    known = value === 1'b0 || value === 1'b1;
  endfunction

  task load_state;
    begin
{nl.join(loads)}
    end
  endtask

  task clear_state;
    begin
{nl.join(clears)}
    end
  endtask

  // Next state of every flip-flop in reset under random states and inputs
  task classify;
    begin
      moved = 0;
      for (trial = 0; trial < TRIALS; trial = trial + 1) begin
        for (index = 0; index < FLOPS; index = index + 32) begin
          trial_q[index+:32] = $random;
        end
{nl.join(f"        {signal} = {{{', '.join(['$random'] * ((width + 31) // 32))}}};" for signal, width in inputs)}
        load_state;
        #0.01;
        for (index = 0; index < FLOPS; index = index + 1) begin
          if (trial == 0) begin
            first_d[index] = flop_d[index];
          end else if (known(flop_d[index]) && known(first_d[index])
                       && flop_d[index] !== first_d[index]) begin
            moved[index] = 1'b1;
          end
        end
      end
      is_reset = required | (typed & ~moved);
      reset_count = 0;
      typed_free = 0;
      unfixed = 0;
      untyped_fixed = 0;
      listing = $fopen("{out_dir}/classes.txt", "w");
      for (index = 0; index < FLOPS; index = index + 1) begin
        reset_count = reset_count + is_reset[index];
        typed_free = typed_free + (typed[index] && !is_reset[index]);
        untyped_fixed = untyped_fixed + (!typed[index] && !moved[index] && known(first_d[index]));
        $fdisplay(listing, "%0d %0d", index, is_reset[index]);
        if (required[index] && moved[index]) begin
          unfixed = unfixed + 1;
          $display("gls_ff_%0d has a reset type, but its next state in reset is not fixed", index);
        end
      end
      $fclose(listing);
    end
  endtask

  // Reset flip-flops unknown at the end of reset
  task check_reset;
    begin
      unknown = 0;
      free_unknown = 0;
      listing = $fopen("{out_dir}/unknown.txt", "w");
      for (index = 0; index < FLOPS; index = index + 1) begin
        gone[index] = !known(flop_q[index]);
        if (gone[index] && is_reset[index]) begin
          unknown = unknown + 1;
          $fdisplay(listing, "gls_ff_%0d 0", index);
        end
        free_unknown = free_unknown + (gone[index] && !is_reset[index]);
      end
      $fclose(listing);
    end
  endtask

  // Reset flip-flops that turn unknown while idle, with the cycle
  task check_idle;
    begin
      for (index = 0; index < FLOPS; index = index + 1) begin
        if (is_reset[index] && !gone[index] && !known(flop_q[index])) begin
          gone[index] = 1'b1;
          lost = lost + 1;
          $fdisplay(listing, "gls_ff_%0d %0d", index, cycle + 1);
        end
      end
    end
  endtask

  task count_free;
    begin
      free_end = 0;
      for (index = 0; index < FLOPS; index = index + 1) begin
        free_end = free_end + (!is_reset[index] && !known(flop_q[index]));
      end
    end
  endtask

{nl.join(port_task("check_in_reset", in_reset, False))}

{nl.join(port_task("check_idle_ports", idle_values, True))}

  // Random states and inputs for the classification, cleared before the
  // first clock edge so that every flip-flop still starts unknown
  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    port_errors = 0;
    lost = 0;
    classify;
    clear_state;
{nl.join(f"    {signal} = 0;" for signal, _ in inputs)}
    #0.01;

    // Inputs idle at zero, changed on the falling edge only
    fork
      forever #1.25 clk = ~clk;
    join_none
    for (cycle = 0; cycle < {reset_cycles}; cycle = cycle + 1) begin
      @(negedge clk);
      check_in_reset;
    end
    check_reset;

    rst_n = 1'b1;
    listing = $fopen("{out_dir}/lost.txt", "w");
    for (cycle = 0; cycle < {IDLE_CYCLES}; cycle = cycle + 1) begin
      @(negedge clk);
      check_idle;
      check_idle_ports;
    end
    $fclose(listing);
    count_free;

    $display("reset flip-flops: %0d, next state not fixed in reset: %0d, unknown after {reset_cycles} reset cycles: %0d, unknown later in {IDLE_CYCLES} idle cycles: %0d",
             reset_count, unfixed, unknown, lost);
    $display("flip-flops without reset: %0d (%0d with a reset type in the name), unknown after reset: %0d, after the idle cycles: %0d",
             FLOPS - reset_count, typed_free, free_unknown, free_end);
    $display("without a reset type, next state fixed in reset: %0d", untyped_fixed);
    $display("ports defined at reset: {len(in_reset)}, errors: %0d", port_errors);
    if (unfixed + unknown + lost + port_errors == 0) begin
      $display("gls {top}: PASS, every reset flip-flop and defined port known in reset and {IDLE_CYCLES} idle cycles");
    end else begin
      $display("gls {top}: FAIL, %0d reset flip-flops not fixed in reset, %0d unknown after reset, %0d later, %0d port errors",
               unfixed, unknown, lost, port_errors);
    end
    $finish;
  end

endmodule
"""

with open(f"{out_dir}/gls_tb.v", "w") as bench:
    bench.write(text)
print(f"gls {top}: {count} flip-flops ({kinds['required']} with an active-low reset type in the name, "
      f"{kinds['reset']} with an active-high one, {kinds['free']} without, "
      f"{kinds['unnamed']} without a type), {len(ports)} ports, {len(in_reset)} defined at reset")
