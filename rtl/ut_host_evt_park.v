// ============================================================================
// ut_host_evt_park.v : parked session records of one session
// ============================================================================

module ut_host_evt_park (
    clk,
    rst_n,
    write_i,
    append_i,
    record_i,
    slot_i,
    phase_i,
    rx_ns_i,
    tx_ns_i,
    issue_i,
    pop_i,
    drop_i,
    keep_i,
    empty_o,
    full_o,
    waiting_o,
    record_o,
    slot_o,
    phase_o,
    rx_ns_o,
    tx_ns_o
);

  // The depth must be a power of two, because the low bits of the pointers
  // index the store.
  parameter DEPTH = 4;
  parameter REC_W = 151;

  localparam IDX_W = $clog2(DEPTH);
  localparam PTR_W = IDX_W + 1;

  input wire clk;
  input wire rst_n;

  input wire write_i;
  input wire append_i;
  input wire [REC_W-1:0] record_i;
  input wire [15:0] slot_i;
  input wire phase_i;
  input wire [63:0] rx_ns_i;
  input wire [63:0] tx_ns_i;
  input wire issue_i;
  input wire pop_i;
  input wire drop_i;
  input wire keep_i;

  output wire empty_o;
  output wire full_o;
  output wire waiting_o;
  output wire [REC_W-1:0] record_o;
  output wire [15:0] slot_o;
  output wire phase_o;
  output wire [63:0] rx_ns_o;
  output wire [63:0] tx_ns_o;

  // ==========================================================================
  // Pointers
  // ==========================================================================
  // Records from head up to issue are being written again, and records from
  // issue up to tail wait.
  reg [PTR_W-1:0] park_head_q;
  reg [PTR_W-1:0] park_issue_q;
  reg [PTR_W-1:0] park_tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_head_q  <= {PTR_W{1'b0}};
      park_issue_q <= {PTR_W{1'b0}};
      park_tail_q  <= {PTR_W{1'b0}};
    end else begin
      if (pop_i) begin
        park_head_q <= park_head_q + 1'b1;
      end

      // A kept session restarts from its oldest record once it is released.
      if (keep_i) begin
        park_issue_q <= park_head_q;
      end else if (issue_i) begin
        park_issue_q <= park_issue_q + 1'b1;
      end

      if (append_i) begin
        park_tail_q <= park_tail_q + 1'b1;
      end else if (drop_i) begin
        park_tail_q <= park_tail_q - 1'b1;
      end
    end
  end

  assign empty_o   = (park_head_q == park_tail_q);
  assign full_o    = (park_tail_q == {~park_head_q[IDX_W], park_head_q[IDX_W-1:0]});
  assign waiting_o = (park_issue_q != park_tail_q);

  // ==========================================================================
  // Store
  // ==========================================================================
  reg  [REC_W-1:0] park_rec_q                               [0:DEPTH-1];
  reg  [     15:0] park_slot_q                              [0:DEPTH-1];
  reg              park_phase_q                             [0:DEPTH-1];
  reg  [     63:0] park_rx_ns_q                             [0:DEPTH-1];
  reg  [     63:0] park_tx_ns_q                             [0:DEPTH-1];

  wire [IDX_W-1:0] park_tail_idx = park_tail_q[IDX_W-1:0];
  wire [IDX_W-1:0] park_issue_idx = park_issue_q[IDX_W-1:0];

  always @(posedge clk) begin
    if (write_i) begin
      park_rec_q[park_tail_idx]   <= record_i;
      park_slot_q[park_tail_idx]  <= slot_i;
      park_phase_q[park_tail_idx] <= phase_i;
      park_rx_ns_q[park_tail_idx] <= rx_ns_i;
      park_tx_ns_q[park_tail_idx] <= tx_ns_i;
    end
  end

  assign record_o = park_rec_q[park_issue_idx];
  assign slot_o   = park_slot_q[park_issue_idx];
  assign phase_o  = park_phase_q[park_issue_idx];
  assign rx_ns_o  = park_rx_ns_q[park_issue_idx];
  assign tx_ns_o  = park_tx_ns_q[park_issue_idx];

endmodule
