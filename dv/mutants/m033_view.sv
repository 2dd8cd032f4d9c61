// Replica signals that the m033 miter compares in place of the raw point value and chip window.
module m033_seen
  import nen_pkg::*;
  import nen_acq_pkg::*;
(
    input logic                               out_valid_o,
    input logic signed [    AcqSpecWidth-1:0] out_value_o,
    input logic        [     WindowChips-1:0] chips_q,
    input logic        [WindowCountWidth-1:0] chip_count_q,
    input logic        [WindowCountWidth-1:0] chip_index_q
);
  (* keep *) logic signed [AcqSpecWidth-1:0] seen_value;  // the point value counts with its valid
  (* keep *) logic [WindowChips-1:0] seen_chips;  // the window counts while it holds unread chips

  assign seen_value = out_valid_o ? out_value_o : '0;
  assign seen_chips = (chip_index_q != chip_count_q) ? chips_q : '0;
endmodule

bind nen_acq_replica m033_seen u_seen (
    .out_valid_o (out_valid_o),
    .out_value_o (out_value_o),
    .chips_q     (chips_q),
    .chip_count_q(chip_count_q),
    .chip_index_q(chip_index_q)
);
