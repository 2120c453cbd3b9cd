interface kl_pool_if (
    input logic clk
);
  import kl_pkg::*;
  import kl_pool_tb_pkg::*;

  logic rst_n;

  // epochs
  logic close;
  epoch_t close_epoch;
  logic drain;
  epoch_t drain_epoch;
  logic advance;
  logic ready;

  // reservations
  logic [KINDS-1:0][RESERVE_W-1:0] request;
  logic check;
  logic fits;
  logic covers;
  logic grant;
  logic return_valid;
  logic [KINDS-1:0][RESERVE_W-1:0] return_count;

  // allocation
  logic [KINDS-1:0] unit_valid;
  logic [KINDS-1:0][UNIT_W-1:0] unit;
  logic [KINDS-1:0] alloc;

  // frees
  logic free;
  logic free_ready;
  logic [1:0] free_kind;
  logic [UNIT_W-1:0] free_unit;
  logic free_deferred;

  // counts and errors
  logic [KINDS-1:0][31:0] free_count;
  logic [KINDS-1:0][31:0] deferred_count;
  logic corrected;
  logic uncorrectable;

endinterface
