#!/usr/bin/env python3
import os
import sys

# Writes gv_bsw_token.v, gv_bsw_vlc.v and gv_bsw_cbp.v of rtl/bsw from the code tables of
# ITU-T H.264 below.
# Run from the repository root.

# Table 9-5, columns 0 <= nC < 2, 2 <= nC < 4, 4 <= nC < 8 and nC = -1.
# Row TotalCoeff, entry TrailingOnes.
COEFF_TOKEN = {
    0: [
        ["1"],
        ["000101", "01"],
        ["00000111", "000100", "001"],
        ["000000111", "00000110", "0000101", "00011"],
        ["0000000111", "000000110", "00000101", "000011"],
        ["00000000111", "0000000110", "000000101", "0000100"],
        ["0000000001111", "00000000110", "0000000101", "00000100"],
        ["0000000001011", "0000000001110", "00000000101", "000000100"],
        ["0000000001000", "0000000001010", "0000000001101", "0000000100"],
        ["00000000001111", "00000000001110", "0000000001001", "00000000100"],
        ["00000000001011", "00000000001010", "00000000001101", "0000000001100"],
        ["000000000001111", "000000000001110", "00000000001001", "00000000001100"],
        ["000000000001011", "000000000001010", "000000000001101", "00000000001000"],
        ["0000000000001111", "000000000000001", "000000000001001", "000000000001100"],
        ["0000000000001011", "0000000000001110", "0000000000001101", "000000000001000"],
        ["0000000000000111", "0000000000001010", "0000000000001001", "0000000000001100"],
        ["0000000000000100", "0000000000000110", "0000000000000101", "0000000000001000"],
    ],
    1: [
        ["11"],
        ["001011", "10"],
        ["000111", "00111", "011"],
        ["0000111", "001010", "001001", "0101"],
        ["00000111", "000110", "000101", "0100"],
        ["00000100", "0000110", "0000101", "00110"],
        ["000000111", "00000110", "00000101", "001000"],
        ["00000001111", "000000110", "000000101", "000100"],
        ["00000001011", "00000001110", "00000001101", "0000100"],
        ["000000001111", "00000001010", "00000001001", "000000100"],
        ["000000001011", "000000001110", "000000001101", "00000001100"],
        ["000000001000", "000000001010", "000000001001", "00000001000"],
        ["0000000001111", "0000000001110", "0000000001101", "000000001100"],
        ["0000000001011", "0000000001010", "0000000001001", "0000000001100"],
        ["0000000000111", "00000000001011", "0000000000110", "0000000001000"],
        ["00000000001001", "00000000001000", "00000000001010", "0000000000001"],
        ["00000000000111", "00000000000110", "00000000000101", "00000000000100"],
    ],
    2: [
        ["1111"],
        ["001111", "1110"],
        ["001011", "01111", "1101"],
        ["001000", "01100", "01110", "1100"],
        ["0001111", "01010", "01011", "1011"],
        ["0001011", "01000", "01001", "1010"],
        ["0001001", "001110", "001101", "1001"],
        ["0001000", "001010", "001001", "1000"],
        ["00001111", "0001110", "0001101", "01101"],
        ["00001011", "00001110", "0001010", "001100"],
        ["000001111", "00001010", "00001101", "0001100"],
        ["000001011", "000001110", "00001001", "00001100"],
        ["000001000", "000001010", "000001101", "00001000"],
        ["0000001101", "000000111", "000001001", "000001100"],
        ["0000001001", "0000001100", "0000001011", "0000001010"],
        ["0000000101", "0000001000", "0000000111", "0000000110"],
        ["0000000001", "0000000100", "0000000011", "0000000010"],
    ],
    4: [
        ["01"],
        ["000111", "1"],
        ["000100", "000110", "001"],
        ["000011", "0000011", "0000010", "000101"],
        ["000010", "00000011", "00000010", "0000000"],
    ],
}

# Tables 9-7 and 9-8, row tzVlcIndex 1..15, entry total_zeros.
TOTAL_ZEROS = [
    ["1", "011", "010", "0011", "0010", "00011", "00010", "000011", "000010",
     "0000011", "0000010", "00000011", "00000010", "000000011", "000000010",
     "000000001"],
    ["111", "110", "101", "100", "011", "0101", "0100", "0011", "0010", "00011",
     "00010", "000011", "000010", "000001", "000000"],
    ["0101", "111", "110", "101", "0100", "0011", "100", "011", "0010", "00011",
     "00010", "000001", "00001", "000000"],
    ["00011", "111", "0101", "0100", "110", "101", "100", "0011", "011", "0010",
     "00010", "00001", "00000"],
    ["0101", "0100", "0011", "111", "110", "101", "100", "011", "0010", "00001",
     "0001", "00000"],
    ["000001", "00001", "111", "110", "101", "100", "011", "010", "0001", "001",
     "000000"],
    ["000001", "00001", "101", "100", "011", "11", "010", "0001", "001", "000000"],
    ["000001", "0001", "00001", "011", "11", "10", "010", "001", "000000"],
    ["000001", "000000", "0001", "11", "10", "001", "01", "00001"],
    ["00001", "00000", "001", "11", "10", "01", "0001"],
    ["0000", "0001", "001", "010", "1", "011"],
    ["0000", "0001", "01", "1", "001"],
    ["000", "001", "1", "01"],
    ["00", "01", "1"],
    ["0", "1"],
]

# Table 9-9 (a), chroma DC 4:2:0, row tzVlcIndex 1..3.
TOTAL_ZEROS_CDC = [
    ["1", "01", "001", "000"],
    ["1", "01", "00"],
    ["1", "0"],
]

# Table 9-10, row zerosLeft 1..6 and above 6, entry run_before.
RUN_BEFORE = [
    ["1", "0"],
    ["1", "01", "00"],
    ["11", "10", "01", "00"],
    ["11", "10", "01", "001", "000"],
    ["11", "10", "011", "010", "001", "000"],
    ["11", "000", "001", "011", "010", "101", "100"],
    ["111", "110", "101", "100", "011", "010", "001", "0001", "00001", "000001",
     "0000001", "00000001", "000000001", "0000000001", "00000000001"],
]

# Table 9-4, codeNum order, Intra_4x4 and Inter columns.
CBP_INTRA = [47, 31, 15, 0, 23, 27, 29, 30, 7, 11, 13, 14, 39, 43, 45, 46,
             16, 3, 5, 10, 12, 19, 21, 26, 28, 35, 37, 42, 44, 1, 2, 4,
             8, 17, 18, 20, 24, 6, 9, 22, 25, 32, 33, 34, 36, 40, 38, 41]
CBP_INTER = [0, 16, 1, 2, 4, 8, 32, 3, 5, 10, 12, 15, 47, 7, 11, 13,
             14, 6, 9, 31, 35, 37, 42, 44, 33, 34, 36, 40, 39, 43, 45, 46,
             17, 18, 20, 24, 19, 21, 26, 28, 23, 27, 29, 30, 22, 25, 38, 41]


def code(bits, width, len_width):
    return "{{{}'d{}, {}'d{}}}".format(len_width, len(bits), width, int(bits, 2))


def header(out, summary, name, ports):
    out("// {}, generated by rtl/bsw/gen_gv_bsw_vlc.py (do not edit)".format(summary))
    out("module {} (".format(name))
    for port in ports:
        out("    " + port)
    out(");")
    out("")


def token_table(out):
    header(out, "CAVLC coeff_token codes", "gv_bsw_token", [
        "input  wire [2:0]  token_class,    // 0, 1, 2: nC below 2, 4, 8; 3: nC of 8 or more; 4: chroma DC",
        "input  wire [4:0]  token_total,",
        "input  wire [1:0]  token_ones,",
        "output reg  [20:0] token_code      // length (5), then code right-aligned (16)",
    ])
    out("    // COEFF_TOKEN")
    out("    always @(*) begin")
    out("        case ({token_class, token_total, token_ones})")
    for cls in (0, 1, 2, 4):
        for total, row in enumerate(COEFF_TOKEN[cls]):
            for ones, bits in enumerate(row):
                out("            {{3'd{}, 5'd{}, 2'd{}}}: token_code = {};".format(
                    cls, total, ones, code(bits, 16, 5)))
    for total in range(17):
        for ones in range(min(total, 3) + 1):
            bits = "000011" if total == 0 else format(((total - 1) << 2) | ones, "06b")
            out("            {{3'd3, 5'd{}, 2'd{}}}: token_code = {};".format(
                total, ones, code(bits, 16, 5)))
    out("            default: token_code = 21'd0;")
    out("        endcase")
    out("    end")
    out("")
    out("endmodule")


def zeros_run_table(out):
    header(out, "CAVLC total_zeros and run_before codes", "gv_bsw_vlc", [
        "input  wire        zeros_chroma_dc,",
        "input  wire [3:0]  zeros_index,    // tzVlcIndex",
        "input  wire [3:0]  zeros_total,",
        "output reg  [12:0] zeros_code,     // length (4), then code (9)",
        "input  wire [3:0]  run_left,       // zerosLeft",
        "input  wire [3:0]  run_value,",
        "output reg  [14:0] run_code        // length (4), then code (11)",
    ])
    out("    // TOTAL_ZEROS")
    out("    always @(*) begin")
    out("        case ({zeros_chroma_dc, zeros_index, zeros_total})")
    for index, row in enumerate(TOTAL_ZEROS, start=1):
        for zeros, bits in enumerate(row):
            out("            {{1'b0, 4'd{}, 4'd{}}}: zeros_code = {};".format(
                index, zeros, code(bits, 9, 4)))
    for index, row in enumerate(TOTAL_ZEROS_CDC, start=1):
        for zeros, bits in enumerate(row):
            out("            {{1'b1, 4'd{}, 4'd{}}}: zeros_code = {};".format(
                index, zeros, code(bits, 9, 4)))
    out("            default: zeros_code = 13'd0;")
    out("        endcase")
    out("    end")
    out("")

    out("    // RUN_BEFORE")
    out("    always @(*) begin")
    out("        case ({run_left, run_value})")
    for left in range(1, 16):
        row = RUN_BEFORE[min(left, 7) - 1]
        for run, bits in enumerate(row):
            if run > left:
                break
            out("            {{4'd{}, 4'd{}}}: run_code = {};".format(left, run, code(bits, 11, 4)))
    out("            default: run_code = 15'd0;")
    out("        endcase")
    out("    end")
    out("")
    out("endmodule")


def cbp_table(out):
    header(out, "coded_block_pattern to codeNum map", "gv_bsw_cbp", [
        "input  wire        cbp_intra,",
        "input  wire [5:0]  cbp_value,",
        "output reg  [5:0]  cbp_code_num",
    ])
    out("    // CODED_BLOCK_PATTERN")
    out("    always @(*) begin")
    out("        case ({cbp_intra, cbp_value})")
    for intra, table in ((1, CBP_INTRA), (0, CBP_INTER)):
        for num, cbp in enumerate(table):
            out("            {{1'b{}, 6'd{}}}: cbp_code_num = 6'd{};".format(intra, cbp, num))
    out("            default: cbp_code_num = 6'd0;")
    out("        endcase")
    out("    end")
    out("")
    out("endmodule")


def main():
    folder = sys.argv[1] if len(sys.argv) > 1 else "rtl/bsw"
    for name, writer in (("gv_bsw_token.v", token_table), ("gv_bsw_vlc.v", zeros_run_table),
                         ("gv_bsw_cbp.v", cbp_table)):
        lines = []
        writer(lines.append)
        with open(os.path.join(folder, name), "w") as handle:
            handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
