module kl_root_copy
  import kl_pkg::*;
  import kl_update_pkg::*;
#(
    localparam int unsigned FAMILIES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // one vrf's pair of descriptors
    input  logic                            i_read,
    input  logic                            i_return,
    input  logic                            i_write,
    input  logic             [   VRF_W-1:0] i_vrf,
    input  logic                            i_family,
    input  root_copy_entry_t                i_entry,
    output root_copy_entry_t [FAMILIES-1:0] o_current,
    output logic             [FAMILIES-1:0] o_current_error,

    // bank select, flipped with the root stage's
    input  logic             i_flip_valid,
    input  logic [VRF_W-1:0] i_flip_vrf,
    output logic             o_pending_bank,

    // memory errors
    output logic o_ecc_corrected,
    output logic o_ecc_uncorrectable
);

  localparam int unsigned ENTRY_W = $bits(root_copy_entry_t);

  logic [NUM_DESCRIPTORS-1:0] written_r;
  logic [NUM_VRF-1:0] bank_r;
  root_copy_entry_t [FAMILIES-1:0] current_r;
  logic [FAMILIES-1:0] current_error_r;
  logic [FAMILIES*ENTRY_W-1:0] rdata;
  logic [FAMILIES-1:0] corrected;
  logic [FAMILIES-1:0] uncorrectable;
  logic [FAMILIES-1:0] written_pair;
  root_copy_entry_t [FAMILIES-1:0] word;

  function automatic root_copy_entry_t empty_entry();
    root_copy_entry_t entry;
    entry = '0;
    entry.descriptor.miss_action = ACTION_DROP;
    return entry;
  endfunction

  kl_ram #(
      .DEPTH (NUM_VRF),
      .WORDS (FAMILIES),
      .WORD_W(ENTRY_W)
  ) u_copy_ram (
      .i_clk          (i_clk),
      .i_en           (i_read || i_write),
      .i_we           (i_write),
      .i_addr         (i_vrf),
      .i_wdata        ({FAMILIES{i_entry}}),
      .i_wmask        (FAMILIES'(1) << i_family),
      .i_poison       (current_error_r),
      .o_rdata        (rdata),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable)
  );

  // An entry never written since reset reads as the empty descriptor, so the copy needs no
  // initialization pass.
  assign written_pair = {written_r[{i_vrf, 1'b1}], written_r[{i_vrf, 1'b0}]};

  always_comb begin
    for (int unsigned f = 0; f < FAMILIES; f++) begin
      word[f] = written_pair[f] ? rdata[f*ENTRY_W+:ENTRY_W] : empty_entry();
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_return) begin
      for (int unsigned f = 0; f < FAMILIES; f++) begin
        current_r[f] <= word[f];
        current_error_r[f] <= written_pair[f] && uncorrectable[f];
      end
    end else if (i_write) begin
      current_r[i_family] <= i_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) written_r <= '0;
    else if (i_write) written_r[{i_vrf, i_family}] <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bank_r <= '0;
    else if (i_flip_valid) bank_r[i_flip_vrf] <= !bank_r[i_flip_vrf];
  end

  assign o_current = current_r;
  assign o_current_error = current_error_r;
  assign o_pending_bank = !bank_r[i_vrf];
  assign o_ecc_corrected = i_return && ((written_pair & corrected) != '0);
  assign o_ecc_uncorrectable = i_return && ((written_pair & uncorrectable) != '0);

  // assertions
`ifndef SYNTHESIS
  a_read_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_read && i_write));

  a_return_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_return |-> $past(i_read, 2));
`endif

endmodule
