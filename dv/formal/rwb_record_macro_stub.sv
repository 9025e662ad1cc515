// Stand-in for the result buffer's memory macro in the record path proof.
// Its read data is cut to a free value in the proof, so the stand-in only has to elaborate.
module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  assign rd_out = '0;

endmodule
