// Covariance inverter core stand-in

module dn_cinv_core
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int CINV_MACS = 128
) (
    input logic clk,
    input logic rst_n,

    input  logic        start,
    input  dn_cov_hdr_t start_hdr,
    output logic        start_ready,

    output logic                               rd_en,
    output logic [$clog2(cov_beats(NANT))-1:0] rd_beat,
    input  logic [              AXIS_IN_W-1:0] rd_data,
    output logic                               raw_done,

    output logic                                         q_wr_en,
    output logic        [$clog2(NANT)-1:0]               q_wr_col,
    output logic        [        NANT-1:0][2*MANT_W-1:0] q_wr_data,
    output logic                                         q_done,
    output logic signed [      QEXP_W-1:0]               q_qexp,
    output logic                                         q_singular
);

  // Fixed latency, arbitrary data: the shell bench derives the same signature from what it sent
  localparam int BEATS = cov_beats(NANT);
  localparam int LATENCY = 20 + CINV_MACS % 7;
  localparam int HELD = 2;

  // Bench code with blocking temporaries and queues
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  typedef struct {
    dn_cov_hdr_t hdr;
    logic [31:0] signature;
    int due;
  } group_t;

  dn_cov_hdr_t reading[$];
  group_t ready[$];
  int held;
  int held_q;
  int to_read;
  int beat;
  int issued_beat;
  int data_beat;
  bit issued;
  bit data_due;
  logic [31:0] signature;
  int cycle;
  int column;

  function automatic logic [31:0] fold(input logic [AXIS_IN_W-1:0] data, input int index);
    logic [31:0] value;
    value = 32'(index) * 32'h9E37_79B9;
    for (int k = 0; k < AXIS_IN_W / 32; k++) begin
      value = {value[30:0], value[31]} ^ data[32*k+:32];
    end
    return value;
  endfunction

  assign start_ready = rst_n && (held_q < HELD);

  always_ff @(posedge clk) begin
    rd_en <= 1'b0;
    raw_done <= 1'b0;
    q_wr_en <= 1'b0;
    q_done <= 1'b0;
    if (!rst_n) begin
      reading.delete();
      ready.delete();
      held = 0;
      held_q <= 0;
      to_read = 0;
      beat = 0;
      issued = 1'b0;
      data_due = 1'b0;
      cycle = 0;
      column = 0;
    end else begin
      cycle++;

      // Take the data of the read whose enable was high in the cycle before last
      if (data_due) begin
        signature = (data_beat == 0) ? fold(rd_data, 0) : signature ^ fold(rd_data, data_beat);
        if (data_beat == BEATS - 1) begin
          ready.push_back('{hdr: reading.pop_front(), signature: signature, due: cycle + LATENCY
                          });
        end
      end
      data_due = issued;
      data_beat = issued_beat;
      issued = 1'b0;

      // Read the raw beats of the oldest group not yet read, one per cycle
      if (to_read != 0) begin
        rd_en <= 1'b1;
        rd_beat <= $clog2(BEATS)'(beat);
        raw_done <= (beat == BEATS - 1);
        issued = 1'b1;
        issued_beat = beat;
        if (beat == BEATS - 1) begin
          beat = 0;
          to_read--;
        end else begin
          beat++;
        end
      end

      // Write the columns of the oldest result, the last one with its done
      if (ready.size() != 0 && cycle >= ready[0].due) begin
        q_wr_en  <= 1'b1;
        q_wr_col <= $clog2(NANT)'(column);
        for (int i = 0; i < NANT; i++) begin
          q_wr_data[i] <= {8'(column), 8'(i), ready[0].signature};
        end
        if (column == NANT - 1) begin
          q_done <= 1'b1;
          q_qexp <= QEXP_W'(int'(ready[0].hdr.csh) + int'(ready[0].hdr.cov_pos));
          q_singular <= ready[0].signature[0];
          void'(ready.pop_front());
          held--;
          column = 0;
        end else begin
          column++;
        end
      end

      if (start && start_ready) begin
        reading.push_back(start_hdr);
        held++;
        to_read++;
      end
      held_q <= held;
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

endmodule
