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

    // OSD QUEUE UPDATE
    input  logic                         osdq_rbuf_req_valid,
    output logic                         osdq_rbuf_req_ready,
    input  logic                         osdq_rbuf_req_write,
    input  logic                         osdq_rbuf_req_half,
    input  logic           [  CandW-1:0] osdq_rbuf_req_index,
    input  result_record_t               osdq_rbuf_req_record,
    output logic           [RecordW-1:0] rbuf_osdq_rd_data,

    // DUPLICATE FILTER UPDATE
    input  logic                         dup_rbuf_req_valid,
    output logic                         dup_rbuf_req_ready,
    input  logic                         dup_rbuf_req_write,
    input  logic                         dup_rbuf_req_half,
    input  logic           [  CandW-1:0] dup_rbuf_req_index,
    input  result_record_t               dup_rbuf_req_record,
    output logic           [RecordW-1:0] rbuf_dup_rd_data,

    // WRITER READ
    input  logic               wr_rbuf_rd_valid,
    input  logic               wr_rbuf_rd_half,
    input  logic [  CandW-1:0] wr_rbuf_rd_index,
    output logic [RecordW-1:0] rbuf_wr_rd_data
);

  logic           [      1:0][RecordW-1:0] half_read_data;
  logic                                    read_half_q;
  logic                                    update_read_half_q;
  logic                                    update_valid;
  logic                                    update_write;
  logic                                    update_half;
  logic           [CandW-1:0]              update_index;
  result_record_t                          update_record;

  // UPDATE ARBITER
  // Scheduler writes are always taken, so an update waits for a cycle without one. The OSD queue
  // and the duplicate filter work on one job at different times, and the OSD queue wins a tie.
  assign osdq_rbuf_req_ready = !sched_rbuf_wr_valid;
  assign dup_rbuf_req_ready  = !sched_rbuf_wr_valid && !osdq_rbuf_req_valid;

  always_comb begin
    update_valid  = 1'b0;
    update_write  = 1'b0;
    update_half   = 1'b0;
    update_index  = '0;
    update_record = '0;
    if (osdq_rbuf_req_valid) begin
      update_valid  = 1'b1;
      update_write  = osdq_rbuf_req_write;
      update_half   = osdq_rbuf_req_half;
      update_index  = osdq_rbuf_req_index;
      update_record = osdq_rbuf_req_record;
    end else if (dup_rbuf_req_valid) begin
      update_valid  = 1'b1;
      update_write  = dup_rbuf_req_write;
      update_half   = dup_rbuf_req_half;
      update_index  = dup_rbuf_req_index;
      update_record = dup_rbuf_req_record;
    end
    if (sched_rbuf_wr_valid) update_valid = 1'b0;
  end

  // HALVES
  // A half belongs to one job at a time, so the scheduler side and the writer never meet on one
  // half.
  for (genvar half = 0; half < 2; half++) begin : g_half
    logic write_hit;
    logic update_hit;
    logic read_hit;

    assign write_hit  = sched_rbuf_wr_valid && (sched_rbuf_wr_half == 1'(half));
    assign update_hit = update_valid && (update_half == 1'(half));
    assign read_hit   = wr_rbuf_rd_valid && (wr_rbuf_rd_half == 1'(half));

    rwb_ram_1p #(
        .DEPTH(MaxCand),
        .WIDTH(RecordW)
    ) u_ram (
        .clk  (clk),
        .en   (write_hit || update_hit || read_hit),
        .we   (write_hit || (update_hit && update_write)),
        .addr (write_hit ? sched_rbuf_wr_index : update_hit ? update_index : wr_rbuf_rd_index),
        .wdata(write_hit ? sched_rbuf_wr_record : update_record),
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_read_half_q <= 1'b0;
    end else if (update_valid && !update_write) begin
      update_read_half_q <= update_half;
    end
  end

  assign rbuf_wr_rd_data   = half_read_data[read_half_q];
  assign rbuf_osdq_rd_data = half_read_data[update_read_half_q];
  assign rbuf_dup_rd_data  = half_read_data[update_read_half_q];

endmodule
