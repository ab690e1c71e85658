// =============================================================================
// tk_hdr_decoder_fv.sv : start_ready of the header decoder
// =============================================================================
`include "tk_fv.svh"

module tk_hdr_decoder_fv
  import tk_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic start_ready_o,
  input logic beat_valid_i,
  input logic beat_second_i
);

  // ---------------------------------------------------------------------------
  // Ready kept
  // ---------------------------------------------------------------------------
  // The same register as header_ready_kept_q of the ingress checker, so this
  // assertion states HeaderReadyHeld_M of the ingress proofs as it is assumed
  logic header_first;
  logic ready_kept_q;
  logic ready_q;

  assign header_first = beat_valid_i && !beat_second_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_kept_q <= 1'b0;
      ready_q      <= 1'b1;
    end else begin
      ready_kept_q <= start_ready_o && !header_first;
      ready_q      <= start_ready_o;
    end
  end

  `TK_FV_ASSERT(StartReadyHeld_A, ready_kept_q, start_ready_o)

  `TK_FV_COVER(ReadyDrops_C, ready_q && !start_ready_o)
  `TK_FV_COVER(ReadyReturns_C, !ready_q && start_ready_o)
  `TK_FV_COVER(ReadyKept_C, ready_kept_q && start_ready_o)

`ifndef FORMAL
  int unsigned headers_seen;

  // Counted since the last reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      headers_seen <= 0;
    end else begin
      headers_seen <= headers_seen + 32'(header_first);
    end
  end

  final begin
    $display("%m: checked start_ready over %0d headers", headers_seen);
  end
`endif

`ifdef FORMAL
  // Reset in the first clock, then none
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end
`endif

endmodule

bind tk_hdr_decoder tk_hdr_decoder_fv u_hdr_decoder_fv (.*);
