// synthesis reads the macro from its liberty file, so elaboration keeps this model as a black box
(* blackbox *)
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] mem_r[256];

  // read data is undefined after a write or an idle cycle
  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem_r[addr_in] <= wd_in;
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= mem_r[addr_in];
    else rd_out <= 'x;
  end

endmodule
