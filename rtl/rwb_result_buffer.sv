// Result buffer: two halves of 48 records, written by the scheduler and read by the writer.
module rwb_result_buffer
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SCHEDULER WRITE
    input logic                       sched_rbuf_wr_valid,
    input logic                       sched_rbuf_wr_half,
    input logic           [CandW-1:0] sched_rbuf_wr_index,
    input result_record_t             sched_rbuf_wr_record,

    // WRITER READ
    input  logic               wr_rbuf_rd_valid,
    input  logic               wr_rbuf_rd_half,
    input  logic [  CandW-1:0] wr_rbuf_rd_index,
    output logic [RecordW-1:0] rbuf_wr_rd_data
);

  logic [1:0][RecordW-1:0] half_read_data;
  logic                    read_half_q;

  // HALVES
  // A half belongs to one job at a time, so the scheduler and the writer never meet on one half.
  for (genvar half = 0; half < 2; half++) begin : g_half
    logic write_hit;
    logic read_hit;

    assign write_hit = sched_rbuf_wr_valid && (sched_rbuf_wr_half == 1'(half));
    assign read_hit  = wr_rbuf_rd_valid && (wr_rbuf_rd_half == 1'(half));

    rwb_ram_1p #(
        .DEPTH(MaxCand),
        .WIDTH(RecordW)
    ) u_ram (
        .clk  (clk),
        .en   (write_hit || read_hit),
        .we   (write_hit),
        .addr (write_hit ? sched_rbuf_wr_index : wr_rbuf_rd_index),
        .wdata(sched_rbuf_wr_record),
        .rdata(half_read_data[half])
    );
  end

  // READ SELECT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_half_q <= 1'b0;
    end else if (wr_rbuf_rd_valid) begin
      read_half_q <= wr_rbuf_rd_half;
    end
  end

  assign rbuf_wr_rd_data = half_read_data[read_half_q];

endmodule
