// Behavioural stand-in for the reliability sorter with its fixed ports, for the OSD bench only.
module rwb_reliability_sort
  import rwb_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        osd_sort_start_valid,
    input  logic [NLog2W-1:0]           osd_sort_start_n_log2,
    input  logic                        osd_sort_mag_valid,
    output logic                        osd_sort_mag_ready,
    input  logic [       3:0][MagW-1:0] osd_sort_mag,
    output logic                        sort_osd_done_valid,
    input  logic                        osd_sort_rank_req_valid,
    input  logic [  PosW-1:0]           osd_sort_rank_req_index,
    output logic                        sort_osd_rank_valid,
    output logic [  PosW-1:0]           sort_osd_rank_pos
);

  // The counting sort's own time after the last beat, as the sorter's plan gives it
  localparam int unsigned CountCycles = 40;

  int unsigned size;
  int unsigned taken;
  int unsigned wait_cycles;
  int unsigned magnitude   [MaxN];
  int unsigned rank_pos    [MaxN];
  bit          sorting;

  bit          stall;

  always @(posedge clk) stall <= ($urandom_range(3) == 0);

  assign osd_sort_mag_ready = rst_n && (taken < size) && !stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size                <= 0;
      taken               <= 0;
      sorting             <= 1'b0;
      sort_osd_done_valid <= 1'b0;
      sort_osd_rank_valid <= 1'b0;
    end else begin
      sort_osd_done_valid <= 1'b0;
      sort_osd_rank_valid <= osd_sort_rank_req_valid;
      if (osd_sort_rank_req_valid) sort_osd_rank_pos <= PosW'(rank_pos[osd_sort_rank_req_index]);
      if (osd_sort_start_valid) begin
        size    <= 1 << osd_sort_start_n_log2;
        taken   <= 0;
        sorting <= 1'b0;
      end else if (osd_sort_mag_valid && osd_sort_mag_ready) begin
        for (int lane = 0; lane < 4; lane++) magnitude[taken+lane] = osd_sort_mag[lane];
        taken <= taken + 4;
        if (taken + 4 == size) begin
          sorting     <= 1'b1;
          wait_cycles <= size / 4 + CountCycles;
        end
      end else if (sorting) begin
        if (wait_cycles == 0) begin
          int unsigned next;
          next = 0;
          for (int level = 127; level >= 0; level--) begin
            for (int unsigned pos = 0; pos < size; pos++) begin
              if (magnitude[pos] == level) begin
                rank_pos[next] = pos;
                next++;
              end
            end
          end
          sorting             <= 1'b0;
          sort_osd_done_valid <= 1'b1;
        end else begin
          wait_cycles <= wait_cycles - 1;
        end
      end
    end
  end

endmodule
