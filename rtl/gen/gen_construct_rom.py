#!/usr/bin/env python3

import argparse
import importlib
import pathlib
import sys

import numpy as np
import py3gpp
from py3gpp import helper

SCRIPT = "rtl/gen/gen_construct_rom.py"
DEFAULT_OUTPUT = pathlib.Path(__file__).resolve().parents[1] / "rwb_construct_rom.sv"

K_IL_MAX = 164
CRC_BITS = 24
CRC24C = 0xB2B117  # x^24 term left out

SUBBLOCK_PATTERN = [
    0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
    12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31,
]


# TABLES

# The reliability sequence and the input interleaver come from py3gpp. The sub-block pattern is
# typed in as well, and both copies must agree.
def read_tables():
    reliability = [int(value) for value in helper.frozen_pos_table]
    interleaver = [int(value) for value in helper.polar_precode_interleave(K_IL_MAX)]
    # The package exports the function under its module's name, so the module is looked up by path.
    # With N = 32 every sub-block is one position, so the interleaved ramp is the pattern itself.
    rate_match_module = importlib.import_module("py3gpp.nrRateMatchPolar")
    subblock = [int(value) for value in rate_match_module.subblock_interleaving(np.arange(32))]
    return reliability, interleaver, subblock


# CHECKS

def fail(message):
    sys.exit(f"gen_construct_rom: {message}")


def check_permutation(name, table, size):
    if sorted(table) != list(range(size)):
        fail(f"{name} is not a permutation of 0..{size - 1}")


def crc_rows(payload_bits):
    """Row k is the CRC-24C of a unit vector at bit k, p_0 (D^23) at bit 0."""
    rows = []
    for k in range(payload_bits):
        register = 0
        for bit in range(payload_bits):
            feedback = ((register >> 23) & 1) ^ (1 if bit == k else 0)
            register = (register << 1) & 0xFFFFFF
            if feedback:
                register ^= CRC24C
        rows.append(int(f"{register:024b}"[::-1], 2))
    return rows


def interleaver_for(k_size, interleaver):
    skip = K_IL_MAX - k_size
    return [value - skip for value in interleaver if value >= skip]


def check_crc_order(interleaver):
    """Every CRC bit must follow the payload bits it depends on, for every K of a DCI."""
    full_rows = crc_rows(K_IL_MAX - CRC_BITS)
    for k_size in range(12 + CRC_BITS, K_IL_MAX + 1):
        payload_bits = k_size - CRC_BITS
        rows = full_rows[K_IL_MAX - k_size:]
        order = interleaver_for(k_size, interleaver)
        seen = set()
        for source in order:
            if source < payload_bits:
                seen.add(source)
                continue
            crc_bit = source - payload_bits
            needed = {k for k in range(payload_bits) if (rows[k] >> crc_bit) & 1}
            if not needed <= seen:
                fail(f"K={k_size}: CRC bit {crc_bit} comes before payload bits it depends on")


def information_positions(reliability, k_size, n_size):
    ranked = [position for position in reversed(reliability) if position < n_size]
    return sorted(ranked[:k_size])


def encode(bits, reliability, interleaver, n_log2):
    n_size = 1 << n_log2
    u = np.zeros(n_size, int)
    order = interleaver_for(len(bits), interleaver)
    u[information_positions(reliability, len(bits), n_size)] = bits[order]
    codeword = u.copy()
    span = 1
    while span < n_size:
        for start in range(0, n_size, 2 * span):
            codeword[start:start + span] ^= codeword[start + span:start + 2 * span]
        span *= 2
    return codeword


def check_encoder(reliability, interleaver):
    rng = np.random.default_rng(38212)
    for n_log2 in range(5, 10):
        for k_size in (12, 36, 57, 100, 140, 164):
            if k_size > (1 << n_log2):
                continue
            bits = rng.integers(0, 2, k_size)
            ours = encode(bits, reliability, interleaver, n_log2)
            theirs = py3gpp.nrPolarEncode(bits, 1 << n_log2, nmax=n_log2, iil=True)
            if not np.array_equal(ours, theirs):
                fail(f"encoder differs from py3gpp at K={k_size} N={1 << n_log2}")


def check_rate_match(subblock):
    rng = np.random.default_rng(5411)
    for n_log2 in range(5, 10):
        n_size = 1 << n_log2
        block = n_size // 32
        codeword = rng.integers(0, 2, n_size)
        for e_size in (n_size, n_size + 52, 3 * n_size + 7):
            ours = [codeword[subblock[(e % n_size) // block] * block + e % block]
                    for e in range(e_size)]
            theirs = py3gpp.nrRateMatchPolar(codeword, 0, e_size)
            if not np.array_equal(ours, theirs):
                fail(f"sub-block interleaving differs from py3gpp at N={n_size} E={e_size}")


# OUTPUT

def case_function(name, width, argument, table, full, index_width=None, radix="d"):
    index_width = index_width or width
    lines = [f"  function automatic logic [{width - 1}:0] {name}(input logic [{index_width - 1}:0] "
             f"{argument});",
             f"    case ({argument})"]
    labels = [f"{index_width}'d{entry}:" for entry in range(len(table))]
    if not full:
        labels.append("default:")
    column = max(len(label) for label in labels)
    digits = (width + 3) // 4
    values = [f"{width}'h{value:0{digits}x}" if radix == "h" else f"{width}'d{value}"
              for value in table] + ["'0"]
    for label, value in zip(labels, values):
        lines.append(f"      {label.ljust(column)} return {value};")
    lines += ["    endcase", "  endfunction"]
    return "\n".join(lines)


def lookup_branch(keyword, table_name, function, width, last, index_width=None):
    index_width = index_width or width
    end = "  end" if last else "  end else"
    return f"""{keyword} (TABLE == {table_name}) begin : g_{function}
    if (WIDTH != {width} || INDEX_WIDTH != {index_width}) begin : g_bad_width
      $error("rwb_construct_rom: {table_name} needs WIDTH {width} and INDEX_WIDTH {index_width}");
    end
    for (genvar port = 0; port < PORTS; port++) begin : g_port
      assign value[port] = WIDTH'({function}({index_width}'(index[port])));
    end
{end}"""


def render(reliability, interleaver, subblock_inverse, row_table):
    branches = " ".join([
        lookup_branch("if", "ROM_RELIABILITY", "reliability", 10, False),
        lookup_branch("if", "ROM_INTERLEAVER", "interleaver", 8, False),
        lookup_branch("if", "ROM_SUBBLOCK_INVERSE", "subblock_inverse", 5, False),
        lookup_branch("if", "ROM_CRC_ROW", "crc_row", CRC_BITS, True, 8),
    ])
    return f"""// Generated by {SCRIPT} from the polar code tables of TS 38.212.
module rwb_construct_rom
  import rwb_pkg::*;
#(
    parameter construct_rom_e TABLE = ROM_RELIABILITY,
    parameter int unsigned    PORTS = 1,
    parameter int unsigned    WIDTH = 10,
    parameter int unsigned    INDEX_WIDTH = WIDTH
) (
    input  logic [PORTS-1:0][INDEX_WIDTH-1:0] index,
    output logic [PORTS-1:0][WIDTH-1:0] value
);

  // RELIABILITY SEQUENCE
  // Entry 0 is the least reliable position of the 1024-point code.
{case_function("reliability", 10, "entry", reliability, True)}

  // INPUT INTERLEAVER
  // Pattern for K_IL_max = 164. A shorter K keeps the entries of at least 164 - K.
{case_function("interleaver", 8, "entry", interleaver, False)}

  // INVERSE SUB-BLOCK PATTERN
  // Entry q is the sub-block b with P(b) = q.
{case_function("subblock_inverse", 5, "block", subblock_inverse, True)}

  // CRC ROWS
  // Entry d is r_k for k = A' - 1 - d, with p_t at bit t.
{case_function("crc_row", CRC_BITS, "distance", row_table, False, 8, "h")}

  // LOOKUP
  {branches}

endmodule
"""


def crc_row_table():
    """Entry d is x^(24 + d) mod g, p_0 (D^23) at bit 0, so r_k of any A' is entry A' - 1 - k."""
    table = []
    register = CRC24C
    for _ in range(K_IL_MAX - CRC_BITS):
        table.append(int(f"{register:024b}"[::-1], 2))
        register = ((register << 1) & 0xFFFFFF) ^ (CRC24C if register >> 23 else 0)
    full_rows = crc_rows(K_IL_MAX - CRC_BITS)
    if table != full_rows[::-1]:
        fail("CRC row table differs from the unit-vector CRCs")
    return table


def main():
    parser = argparse.ArgumentParser(description="Write the code construction ROMs.")
    parser.add_argument("--output", type=pathlib.Path, default=DEFAULT_OUTPUT)
    arguments = parser.parse_args()

    reliability, interleaver, subblock = read_tables()
    check_permutation("reliability sequence", reliability, 1024)
    check_permutation("input interleaver", interleaver, K_IL_MAX)
    check_permutation("sub-block pattern", subblock, 32)
    if subblock != SUBBLOCK_PATTERN:
        fail("py3gpp's sub-block pattern differs from table 5.4.1.1-1")
    check_crc_order(interleaver)
    check_encoder(reliability, interleaver)
    check_rate_match(subblock)

    subblock_inverse = [subblock.index(block) for block in range(32)]
    arguments.output.write_text(render(reliability, interleaver, subblock_inverse,
                                       crc_row_table()))


if __name__ == "__main__":
    main()
