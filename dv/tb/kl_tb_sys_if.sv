interface kl_tb_sys_if (
    input logic i_clk
);

  logic rst_n;

endinterface
