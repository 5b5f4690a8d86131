#!/usr/bin/env python3
"""Write behavioural models of the ASAP7 RAM macros for lint and simulation.

The macros the RAM wrappers use are read from syn/mdp_ram_macro_1p.sv and
syn/mdp_ram_macro_1r1w.sv, and each shape is taken from the macro's name. The
models behave like the platform's own models: read data is unknown after every
clock with the read enable low, and a read in the cycle of a write to the same
word returns the old word. Verilator turns an explicit x into a constant, so
under Verilator a deselected macro drives a new random word on every clock
instead, which a test can tell from held data. A write stores the new word,
where the platform's models OR it into the old one. The models are never read
by the synthesis flow, which takes the macros from the platform's Liberty files.
"""

import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent
SINGLE_PORT = """module {name} (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [{aw}-1:0]  addr_in,
    input  logic [{bits}-1:0] wd_in,
    output logic [{bits}-1:0] rd_out
);
  logic [{bits}-1:0] mem[{words}];
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end else begin
{unknown_rd_out}
    end
  end
endmodule
"""
REGISTER_FILE = """module {name} (
    input  logic             rclk,
    input  logic             wclk,
    input  logic             ren_in,
    input  logic             wen_in,
    input  logic [{aw}-1:0]  raddr_in,
    input  logic [{aw}-1:0]  waddr_in,
    input  logic [{bits}-1:0] wdata_in,
    input  logic [{bits}-1:0] wmask_in,
    output logic [{bits}-1:0] rdata_out
);
  logic [{bits}-1:0] mem[{words}];
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
{unknown_rdata_out}
    end
  end
endmodule
"""
UNKNOWN = """`ifdef VERILATOR
      {port} <= {bits}'({{{words}}});
`else
      {port} <= 'x;
`endif"""


def unknown(port, bits):
    words = ", ".join(["$urandom"] * ((bits + 31) // 32))
    return UNKNOWN.format(port=port, bits=bits, words=words)


def macros(path):
    text = path.read_text()
    found = re.findall(r"^\s*(fake\w+_(\d+)x(\d+))\s+u_macro\b", text, re.M)
    if not found:
        sys.exit(f"macro_models: no macro instance found in {path}")
    return [(name, int(words), int(bits)) for name, words, bits in found]


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: syn/macro_models.py OUTPUT.sv")
    parts = ["// Behavioural models of the ASAP7 RAM macros, written by syn/macro_models.py\n",
             "/* verilator lint_off DECLFILENAME */\n",
             "/* verilator lint_off MULTITOP */\n"]
    for template, source in ((SINGLE_PORT, "mdp_ram_macro_1p.sv"),
                             (REGISTER_FILE, "mdp_ram_macro_1r1w.sv")):
        for name, words, bits in macros(ROOT / source):
            aw = max(1, (words - 1).bit_length())
            parts.append(template.format(name=name, words=words, bits=bits, aw=aw,
                                         unknown_rd_out=unknown("rd_out", bits),
                                         unknown_rdata_out=unknown("rdata_out", bits)))
    pathlib.Path(sys.argv[1]).write_text("\n".join(parts))
    print(f"macro_models: wrote {sys.argv[1]}")


if __name__ == "__main__":
    main()
