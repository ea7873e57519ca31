#!/usr/bin/env python3
"""Write the copies of psb_resume_fetch and psb_fifo that the m34 proof reads."""

import argparse
from pathlib import Path

from apply_row import mutate, table_row

ROOT = Path(__file__).resolve().parent.parent.parent

FIFO_PORTS = """\
    output logic [COUNT_W-1:0] o_count,
    output logic [DEPTH-1:0][WIDTH-1:0] o_state_slots,
    output logic [PTR_W-1:0] o_state_head,
    output logic [PTR_W-1:0] o_state_tail
"""

FIFO_STATE = """\
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_state
    assign o_state_slots[entry] = slot_r[entry];
  end
  assign o_state_head = head_r;
  assign o_state_tail = tail_r;

endmodule
"""

FETCH_PORTS = """\
    output logic        [      4:0] o_chunk_fails,

    output logic [FETCH_SLOTS-1:0] o_state_valid,
    output logic [FETCH_SLOTS-1:0] o_state_issued,
    output flash_addr_t [FETCH_SLOTS-1:0] o_state_addr,
    output logic [FETCH_SLOTS-1:0][SEQ_W-1:0] o_state_seq,
    output logic [FETCH_SLOTS-1:0][7:0] o_state_type,
    output logic [FETCH_SLOTS-1:0][31:0] o_state_crc,
    output logic [DECODERS-1:0] o_state_open,
    output logic [DECODERS-1:0][FETCH_SLOT_W-1:0] o_state_open_slot,
    output logic [DECODERS-1:0][CHAN_W-1:0] o_state_open_chan,
    output logic [DECODERS-1:0] o_state_offer,
    output logic [DECODERS-1:0][1:0][FETCH_SLOT_W-1:0] o_state_lane_slots,
    output logic [DECODERS-1:0] o_state_lane_head,
    output logic [DECODERS-1:0] o_state_lane_tail,
    output logic [DECODERS-1:0][1:0] o_state_lane_count
);
"""

FETCH_STATE = """\
  assign o_state_valid     = valid_r;
  assign o_state_issued    = issued_r;
  assign o_state_addr      = addr_r;
  assign o_state_seq       = seq_r;
  assign o_state_type      = type_r;
  assign o_state_crc       = crc_r;
  assign o_state_open      = open_r;
  assign o_state_open_slot = open_slot_r;
  assign o_state_open_chan = open_chan_r;
  assign o_state_offer     = offer_r;

endmodule
"""

FIFO_CONNECT = """\
        .o_count     (o_state_lane_count[lane]),
        .o_state_slots(o_state_lane_slots[lane]),
        .o_state_head(o_state_lane_head[lane]),
        .o_state_tail(o_state_lane_tail[lane])
"""


def replace_once(text, old, new, name):
    if text.count(old) != 1:
        raise SystemExit(f"m34_copies: {name} found {text.count(old)} times, expected once")
    return text.replace(old, new)


def expose_fetch(text):
    text = replace_once(text, "    output logic        [      4:0] o_chunk_fails\n);\n", FETCH_PORTS,
                        "fetch port list end")
    text = replace_once(text, "        .o_count     ()\n", FIFO_CONNECT, "fifo count pin")
    return replace_once(text, "\nendmodule\n", "\n" + FETCH_STATE, "fetch endmodule")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", type=Path, default=ROOT / "rtl")
    parser.add_argument("out", type=Path)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    fifo = (args.rtl / "psb_fifo.sv").read_text()
    fifo = replace_once(fifo, "    output logic [COUNT_W-1:0] o_count\n", FIFO_PORTS, "fifo count port")
    fifo = replace_once(fifo, "\nendmodule\n", "\n" + FIFO_STATE, "fifo endmodule")
    (args.out / "psb_fifo.sv").write_text(fifo)

    design = (args.rtl / "psb_resume_fetch.sv").read_text()
    (args.out / "psb_resume_fetch.sv").write_text(expose_fetch(design))

    # The row is applied on its own line only, as the mutation runner does.
    file, line, old, new = table_row("m34")
    if file != "psb_resume_fetch.sv":
        raise SystemExit(f"m34_copies: row m34 is on {file}")
    mutated, _ = mutate(design, line, old, new)
    mutant = replace_once(mutated, "module psb_resume_fetch\n", "module psb_resume_fetch_m34\n",
                          "module name")
    (args.out / "psb_resume_fetch_m34.sv").write_text(expose_fetch(mutant))


if __name__ == "__main__":
    main()
