module kl_csr
  import kl_pkg::*;
#(
    parameter int unsigned NUM_ECC_SOURCES = 1,
    parameter int unsigned LEAK_W = 8,
    parameter bit BUILD_B = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // host control
    input  logic        i_s_axil_awvalid,
    output logic        o_s_axil_awready,
    input  logic [11:0] i_s_axil_awaddr,
    input  logic [ 2:0] i_s_axil_awprot,
    input  logic        i_s_axil_wvalid,
    output logic        o_s_axil_wready,
    input  logic [31:0] i_s_axil_wdata,
    input  logic [ 3:0] i_s_axil_wstrb,
    output logic        o_s_axil_bvalid,
    input  logic        i_s_axil_bready,
    output logic [ 1:0] o_s_axil_bresp,
    input  logic        i_s_axil_arvalid,
    output logic        o_s_axil_arready,
    input  logic [11:0] i_s_axil_araddr,
    input  logic [ 2:0] i_s_axil_arprot,
    output logic        o_s_axil_rvalid,
    input  logic        i_s_axil_rready,
    output logic [31:0] o_s_axil_rdata,
    output logic [ 1:0] o_s_axil_rresp,
    output logic        o_irq,

    // initialization
    input logic                    i_init_active,
    input logic [INIT_INDEX_W-1:0] i_init_index,
    input logic                    i_init_done,

    // commands and completions
    output logic        o_cmd_valid,
    input  logic        i_cmd_ready,
    output command_t    o_cmd,
    output logic        o_cmd_ecc_error,
    input  logic        i_cpl_valid,
    output logic        o_cpl_ready,
    input  completion_t i_cpl,

    // status and events
    input logic                             i_fatal_host_memory,
    input logic                             i_fatal_free_list,
    input logic                             i_fatal_record,
    input ecc_event_t [NUM_ECC_SOURCES-1:0] i_ecc,
    input logic                             i_host_error,
    input logic                             i_flip,
    input logic       [         LEAK_W-1:0] i_unit_leaks,

    // configuration
    output logic [ 7:0] o_free_select,
    input  logic [31:0] i_free_count,
    input  logic [31:0] i_deferred_count,
    output logic [63:0] o_record_base,
    output logic        o_scrub_enable
);

  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned REG_W = 32;
  localparam int unsigned FIFO_DEPTH = 64;
  localparam int unsigned FIFO_INDEX_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 1);

  // register offsets
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONTROL = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_RECORD_BASE_LO = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_RECORD_BASE_HI = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_WORD0 = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_PUSH = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_FREE = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_WORD0 = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_WORD1 = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_POP = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_COUNT = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_CORRECTED = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_UNCORRECTABLE = 12'h064;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_LAST = 12'h068;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_ACCEPTED = 12'h070;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_FAILED = 12'h074;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_OVERFLOW = 12'h078;
  localparam logic [AXIL_ADDR_W-1:0] REG_HOST_ERRORS = 12'h07C;
  localparam logic [AXIL_ADDR_W-1:0] REG_FLIPS = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_UNIT_LEAKS = 12'h084;
  localparam logic [AXIL_ADDR_W-1:0] REG_FREE_SELECT = 12'h090;
  localparam logic [AXIL_ADDR_W-1:0] REG_FREE_COUNT = 12'h094;
  localparam logic [AXIL_ADDR_W-1:0] REG_DEFERRED_COUNT = 12'h098;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_LOOKUP_CORRECTED = 12'h0A0;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_LOOKUP_UNCORRECTABLE = 12'h0A4;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_LOOKUP_LAST = 12'h0A8;

  // command staging words sit at REG_CMD_WORD0 + 4 * word
  localparam int unsigned WORD_SELECT_LSB = 2;
  localparam int unsigned WORD_SELECT_W = $clog2(COMMAND_WORDS);
  localparam logic [AXIL_ADDR_W-1:0] WORD_SELECT_MASK =
      AXIL_ADDR_W'(((1 << WORD_SELECT_W) - 1) << WORD_SELECT_LSB);

  // fixed values and fields
  localparam logic [REG_W-1:0] ID_VALUE = 32'h4B4C_504D;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;
  localparam int unsigned VERSION_BUILD_B = 16;
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_FATAL_LSB = 1;
  localparam int unsigned STATUS_CMD_LEVEL_LSB = 16;
  localparam int unsigned STATUS_CPL_LEVEL_LSB = 24;
  localparam int unsigned CONTROL_SCRUB_ENABLE = 0;
  localparam int unsigned IRQ_W = 4;
  localparam int unsigned IRQ_COMPLETION = 0;
  localparam int unsigned IRQ_UNCORRECTABLE = 1;
  localparam int unsigned IRQ_FATAL = 2;
  localparam int unsigned IRQ_OVERFLOW = 3;
  localparam int unsigned FATAL_W = 3;
  localparam int unsigned RECORD_BASE_LO_LSB = 12;
  localparam int unsigned FREE_SELECT_W = 8;

  // event counters
  localparam int unsigned NUM_COUNTERS = 10;
  localparam int unsigned COUNT_ECC_CORRECTED = 0;
  localparam int unsigned COUNT_ECC_UNCORRECTABLE = 1;
  localparam int unsigned COUNT_CMD_ACCEPTED = 2;
  localparam int unsigned COUNT_CMD_FAILED = 3;
  localparam int unsigned COUNT_CMD_OVERFLOW = 4;
  localparam int unsigned COUNT_HOST_ERRORS = 5;
  localparam int unsigned COUNT_FLIPS = 6;
  localparam int unsigned COUNT_UNIT_LEAKS = 7;
  localparam int unsigned COUNT_ECC_LOOKUP_CORRECTED = 8;
  localparam int unsigned COUNT_ECC_LOOKUP_UNCORRECTABLE = 9;
  localparam logic [AXIL_ADDR_W-1:0] COUNTER_ADDR[NUM_COUNTERS] = '{
      REG_ECC_CORRECTED,
      REG_ECC_UNCORRECTABLE,
      REG_CMD_ACCEPTED,
      REG_CMD_FAILED,
      REG_CMD_OVERFLOW,
      REG_HOST_ERRORS,
      REG_FLIPS,
      REG_UNIT_LEAKS,
      REG_ECC_LOOKUP_CORRECTED,
      REG_ECC_LOOKUP_UNCORRECTABLE
  };

  // the command ram reports as the last ecc source
  localparam int unsigned ECC_SOURCES = NUM_ECC_SOURCES + 1;
  localparam int unsigned ECC_COMMAND = NUM_ECC_SOURCES;
  localparam int unsigned INCREMENT_W = $clog2(ECC_SOURCES + 1);
  localparam int unsigned STEP_W = (INCREMENT_W > LEAK_W) ? INCREMENT_W : LEAK_W;

  function automatic logic command_word_hit(input logic [AXIL_ADDR_W-1:0] addr);
    return (addr & ~WORD_SELECT_MASK) == REG_CMD_WORD0;
  endfunction

  function automatic logic register_mapped(input logic [AXIL_ADDR_W-1:0] addr);
    case (addr)
      REG_ID, REG_VERSION, REG_STATUS, REG_CONTROL, REG_IRQ_STATUS, REG_IRQ_ENABLE,
          REG_RECORD_BASE_LO, REG_RECORD_BASE_HI, REG_CMD_PUSH, REG_CMD_FREE, REG_CPL_WORD0,
          REG_CPL_WORD1, REG_CPL_POP, REG_CPL_COUNT, REG_ECC_CORRECTED, REG_ECC_UNCORRECTABLE,
          REG_ECC_LAST, REG_CMD_ACCEPTED, REG_CMD_FAILED, REG_CMD_OVERFLOW, REG_HOST_ERRORS,
          REG_FLIPS, REG_UNIT_LEAKS, REG_FREE_SELECT, REG_FREE_COUNT, REG_DEFERRED_COUNT,
          REG_ECC_LOOKUP_CORRECTED, REG_ECC_LOOKUP_UNCORRECTABLE, REG_ECC_LOOKUP_LAST:
      return 1'b1;
      default: return command_word_hit(addr);
    endcase
  endfunction

  function automatic logic [INCREMENT_W-1:0] count_ones(input logic [ECC_SOURCES-1:0] flags);
    logic [INCREMENT_W-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < ECC_SOURCES; i++) begin
      count = count + INCREMENT_W'(flags[i]);
    end
    return count;
  endfunction

  // register access
  logic                                     write_valid;
  logic        [           AXIL_ADDR_W-1:0] write_addr;
  logic        [                 REG_W-1:0] write_data;
  logic                                     write_stall;
  logic                                     write_mapped;
  logic                                     write_error;
  logic        [           AXIL_ADDR_W-1:0] read_addr;
  logic        [                 REG_W-1:0] read_data;
  logic                                     read_error;
  logic        [         WORD_SELECT_W-1:0] write_word;
  logic        [         WORD_SELECT_W-1:0] read_word;

  // registers
  logic                                     scrub_enable_r;
  logic                                     scrub_enable_nxt;
  logic        [                 IRQ_W-1:0] irq_enable_r;
  logic        [                 IRQ_W-1:0] irq_enable_nxt;
  logic        [                 IRQ_W-1:1] irq_sticky_r;
  logic        [                 IRQ_W-1:1] irq_sticky_nxt;
  logic        [                 IRQ_W-1:1] irq_set;
  logic        [                 IRQ_W-1:0] irq_status;
  logic                                     irq_r;
  logic                                     irq_nxt;
  logic        [REG_W-1:RECORD_BASE_LO_LSB] record_base_lo_r;
  logic        [REG_W-1:RECORD_BASE_LO_LSB] record_base_lo_nxt;
  logic        [                 REG_W-1:0] record_base_hi_r;
  logic        [                 REG_W-1:0] record_base_hi_nxt;
  logic        [         FREE_SELECT_W-1:0] free_select_r;
  logic        [         FREE_SELECT_W-1:0] free_select_nxt;
  logic        [               FATAL_W-1:0] fatal;
  logic        [               FATAL_W-1:0] fatal_r;
  logic        [               FATAL_W-1:0] fatal_nxt;

  // command staging words
  command_t                                 staged_command_r;
  command_t                                 staged_command_nxt;

  // fifos
  logic                                     push;
  logic                                     push_stall;
  logic                                     overflow;
  logic                                     command_full;
  logic        [          FIFO_LEVEL_W-1:0] command_level;
  logic                                     pop;
  logic                                     completion_valid;
  completion_t                              completion_head;
  logic        [          FIFO_LEVEL_W-1:0] completion_level;
  logic                                     completion_push;

  // command ram
  logic                                     ram_enable;
  logic                                     ram_write;
  logic        [          FIFO_INDEX_W-1:0] ram_addr;
  logic        [             COMMAND_W-1:0] ram_wdata;
  logic        [             COMMAND_W-1:0] ram_rdata;
  logic        [         COMMAND_WORDS-1:0] ram_corrected;
  logic        [         COMMAND_WORDS-1:0] ram_uncorrectable;
  ecc_event_t                               command_ecc;

  // ecc tally
  ecc_event_t  [           ECC_SOURCES-1:0] ecc_r;
  logic        [           ECC_SOURCES-1:0] corrected_flags;
  logic        [           ECC_SOURCES-1:0] uncorrectable_flags;
  logic        [           ECC_SOURCES-1:0] lookup_corrected_flags;
  logic        [           ECC_SOURCES-1:0] lookup_uncorrectable_flags;
  logic        [           INCREMENT_W-1:0] corrected_count_r;
  logic        [           INCREMENT_W-1:0] uncorrectable_count_r;
  logic        [           INCREMENT_W-1:0] lookup_corrected_count_r;
  logic        [           INCREMENT_W-1:0] lookup_uncorrectable_count_r;
  logic                                     last_valid;
  logic                                     last_valid_r;
  logic        [                 REG_W-1:0] last_event;
  logic        [                 REG_W-1:0] last_r;
  logic        [                 REG_W-1:0] ecc_last_r;
  logic        [                 REG_W-1:0] ecc_last_nxt;
  logic                                     lookup_last_valid;
  logic                                     lookup_last_valid_r;
  logic        [                 REG_W-1:0] lookup_last_event;
  logic        [                 REG_W-1:0] lookup_last_r;
  logic        [                 REG_W-1:0] ecc_lookup_last_r;
  logic        [                 REG_W-1:0] ecc_lookup_last_nxt;

  // counters
  logic                                     accepted_event_r;
  logic                                     failed_event_r;
  logic                                     host_error_event_r;
  logic                                     flip_event_r;
  logic        [                STEP_W-1:0] counter_increment            [NUM_COUNTERS];
  logic        [                 REG_W-1:0] counter_r                    [NUM_COUNTERS];
  logic        [                 REG_W-1:0] counter_nxt                  [NUM_COUNTERS];

  // axi4-lite slave
  kl_axil_slave #(
      .AXIL_ADDR_W(AXIL_ADDR_W),
      .AXIL_DATA_W(REG_W)
  ) u_axil_slave (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .o_s_axil_awready(o_s_axil_awready),
      .i_s_axil_awaddr (i_s_axil_awaddr),
      .i_s_axil_awprot (i_s_axil_awprot),
      .i_s_axil_wvalid (i_s_axil_wvalid),
      .o_s_axil_wready (o_s_axil_wready),
      .i_s_axil_wdata  (i_s_axil_wdata),
      .i_s_axil_wstrb  (i_s_axil_wstrb),
      .o_s_axil_bvalid (o_s_axil_bvalid),
      .i_s_axil_bready (i_s_axil_bready),
      .o_s_axil_bresp  (o_s_axil_bresp),
      .i_s_axil_arvalid(i_s_axil_arvalid),
      .o_s_axil_arready(o_s_axil_arready),
      .i_s_axil_araddr (i_s_axil_araddr),
      .i_s_axil_arprot (i_s_axil_arprot),
      .o_s_axil_rvalid (o_s_axil_rvalid),
      .i_s_axil_rready (i_s_axil_rready),
      .o_s_axil_rdata  (o_s_axil_rdata),
      .o_s_axil_rresp  (o_s_axil_rresp),
      .o_write_valid   (write_valid),
      .o_write_addr    (write_addr),
      .o_write_data    (write_data),
      .i_write_stall   (write_stall),
      .i_write_error   (write_error),
      .o_read_addr     (read_addr),
      .i_read_data     (read_data),
      .i_read_error    (read_error)
  );

  // write decode
  assign write_word = write_addr[WORD_SELECT_LSB+:WORD_SELECT_W];
  assign write_stall = (write_addr == REG_CMD_PUSH) && push_stall;
  assign write_mapped = register_mapped(write_addr);
  assign write_error = !write_mapped || ((write_addr == REG_CMD_PUSH) && command_full) ||
      ((write_addr == REG_CPL_POP) && !completion_valid);

  assign push = write_valid && (write_addr == REG_CMD_PUSH) && !command_full;
  assign overflow = write_valid && (write_addr == REG_CMD_PUSH) && command_full;
  assign pop = write_valid && (write_addr == REG_CPL_POP) && completion_valid;

  // read-write registers
  always_comb begin
    scrub_enable_nxt = scrub_enable_r;
    irq_enable_nxt = irq_enable_r;
    record_base_lo_nxt = record_base_lo_r;
    record_base_hi_nxt = record_base_hi_r;
    staged_command_nxt = staged_command_r;
    free_select_nxt = free_select_r;
    if (write_valid) begin
      case (write_addr)
        REG_CONTROL: scrub_enable_nxt = write_data[CONTROL_SCRUB_ENABLE];
        REG_IRQ_ENABLE: irq_enable_nxt = write_data[IRQ_W-1:0];
        REG_RECORD_BASE_LO: record_base_lo_nxt = write_data[REG_W-1:RECORD_BASE_LO_LSB];
        REG_RECORD_BASE_HI: record_base_hi_nxt = write_data;
        REG_FREE_SELECT: free_select_nxt = write_data[FREE_SELECT_W-1:0];
        default: begin
          if (command_word_hit(write_addr))
            staged_command_nxt[REG_W*write_word+:REG_W] = write_data;
        end
      endcase
    end
  end

  // fatal status, held until reset
  assign fatal = {i_fatal_record, i_fatal_free_list, i_fatal_host_memory};
  assign fatal_nxt = fatal_r | fatal;

  // interrupt
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_UNCORRECTABLE] = (uncorrectable_count_r != '0);
    irq_set[IRQ_FATAL] = |(fatal & ~fatal_r);
    irq_set[IRQ_OVERFLOW] = overflow;
    irq_sticky_nxt = irq_sticky_r;
    if (write_valid && (write_addr == REG_IRQ_STATUS)) begin
      irq_sticky_nxt = irq_sticky_r & ~write_data[IRQ_W-1:1];
    end
    irq_sticky_nxt = irq_sticky_nxt | irq_set;
  end

  assign irq_status = {irq_sticky_r, completion_valid};
  assign irq_nxt = |(irq_status & irq_enable_r);

  // command fifo
  kl_command_fifo #(
      .DEPTH(FIFO_DEPTH)
  ) u_command_fifo (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_init_active      (i_init_active),
      .i_init_index       (i_init_index),
      .i_init_done        (i_init_done),
      .i_push             (push),
      .i_push_command     (staged_command_r),
      .o_push_stall       (push_stall),
      .o_full             (command_full),
      .o_level            (command_level),
      .o_cmd_valid        (o_cmd_valid),
      .i_cmd_ready        (i_cmd_ready),
      .o_cmd              (o_cmd),
      .o_cmd_ecc_error    (o_cmd_ecc_error),
      .o_ecc              (command_ecc),
      .o_ram_enable       (ram_enable),
      .o_ram_write        (ram_write),
      .o_ram_addr         (ram_addr),
      .o_ram_wdata        (ram_wdata),
      .i_ram_rdata        (ram_rdata),
      .i_ram_corrected    (ram_corrected),
      .i_ram_uncorrectable(ram_uncorrectable)
  );

  kl_ram #(
      .DEPTH (FIFO_DEPTH),
      .WORDS (COMMAND_WORDS),
      .WORD_W(REG_W)
  ) u_command_ram (
      .i_clk          (i_clk),
      .i_en           (ram_enable),
      .i_we           (ram_write),
      .i_addr         (ram_addr),
      .i_wdata        (ram_wdata),
      .i_wmask        ({COMMAND_WORDS{1'b1}}),
      .i_poison       ('0),
      .o_rdata        (ram_rdata),
      .o_corrected    (ram_corrected),
      .o_uncorrectable(ram_uncorrectable)
  );

  // completion fifo
  kl_completion_fifo #(
      .DEPTH(FIFO_DEPTH)
  ) u_completion_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cpl_valid (i_cpl_valid),
      .o_cpl_ready (o_cpl_ready),
      .i_cpl       (i_cpl),
      .i_pop       (pop),
      .o_head_valid(completion_valid),
      .o_head      (completion_head),
      .o_level     (completion_level)
  );

  assign completion_push = i_cpl_valid && o_cpl_ready;

  // ecc tally: the events arrive late in their cycle, so they are registered before the sums
  always_comb begin
    last_valid = 1'b0;
    last_event = '0;
    lookup_last_valid = 1'b0;
    lookup_last_event = '0;
    for (int unsigned i = 0; i < ECC_SOURCES; i++) begin
      corrected_flags[i] = ecc_r[i].corrected;
      uncorrectable_flags[i] = ecc_r[i].uncorrectable;
      lookup_corrected_flags[i] = ecc_r[i].lookup && ecc_r[i].corrected;
      lookup_uncorrectable_flags[i] = ecc_r[i].lookup && ecc_r[i].uncorrectable;
    end
    for (int i = ECC_SOURCES - 1; i >= 0; i--) begin
      if (ecc_r[i].uncorrectable) begin
        last_valid = 1'b1;
        last_event = {ecc_r[i].memory, ecc_r[i].line};
      end
      if (lookup_uncorrectable_flags[i]) begin
        lookup_last_valid = 1'b1;
        lookup_last_event = {ecc_r[i].memory, ecc_r[i].line};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_r <= '0;
      corrected_count_r <= '0;
      uncorrectable_count_r <= '0;
      lookup_corrected_count_r <= '0;
      lookup_uncorrectable_count_r <= '0;
      last_valid_r <= 1'b0;
      last_r <= '0;
      lookup_last_valid_r <= 1'b0;
      lookup_last_r <= '0;
    end else begin
      ecc_r[NUM_ECC_SOURCES-1:0] <= i_ecc;
      ecc_r[ECC_COMMAND] <= command_ecc;
      corrected_count_r <= count_ones(corrected_flags);
      uncorrectable_count_r <= count_ones(uncorrectable_flags);
      lookup_corrected_count_r <= count_ones(lookup_corrected_flags);
      lookup_uncorrectable_count_r <= count_ones(lookup_uncorrectable_flags);
      last_valid_r <= last_valid;
      last_r <= last_event;
      lookup_last_valid_r <= lookup_last_valid;
      lookup_last_r <= lookup_last_event;
    end
  end

  assign ecc_last_nxt = last_valid_r ? last_r : ecc_last_r;
  assign ecc_lookup_last_nxt = lookup_last_valid_r ? lookup_last_r : ecc_lookup_last_r;

  // saturating counters, a write clears before the same cycle's events count
  always_comb begin
    for (int unsigned i = 0; i < NUM_COUNTERS; i++) counter_increment[i] = '0;
    counter_increment[COUNT_ECC_CORRECTED] = STEP_W'(corrected_count_r);
    counter_increment[COUNT_ECC_UNCORRECTABLE] = STEP_W'(uncorrectable_count_r);
    counter_increment[COUNT_CMD_ACCEPTED] = STEP_W'(accepted_event_r);
    counter_increment[COUNT_CMD_FAILED] = STEP_W'(failed_event_r);
    counter_increment[COUNT_CMD_OVERFLOW] = STEP_W'(overflow);
    counter_increment[COUNT_HOST_ERRORS] = STEP_W'(host_error_event_r);
    counter_increment[COUNT_FLIPS] = STEP_W'(flip_event_r);
    counter_increment[COUNT_UNIT_LEAKS] = STEP_W'(i_unit_leaks);
    counter_increment[COUNT_ECC_LOOKUP_CORRECTED] = STEP_W'(lookup_corrected_count_r);
    counter_increment[COUNT_ECC_LOOKUP_UNCORRECTABLE] = STEP_W'(lookup_uncorrectable_count_r);
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_COUNTERS; i++) begin
      logic [REG_W-1:0] base;
      logic [  REG_W:0] sum;
      base = (write_valid && (write_addr == COUNTER_ADDR[i])) ? '0 : counter_r[i];
      sum = {1'b0, base} + (REG_W + 1)'(counter_increment[i]);
      counter_nxt[i] = sum[REG_W] ? '1 : sum[REG_W-1:0];
    end
  end

  // read multiplexer
  assign read_word  = read_addr[WORD_SELECT_LSB+:WORD_SELECT_W];
  assign read_error = !register_mapped(read_addr);

  always_comb begin
    read_data = '0;
    case (read_addr)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: begin
        read_data[VERSION_BUILD_B] = BUILD_B;
        read_data[15:0] = {VERSION_MAJOR, VERSION_MINOR};
      end
      REG_STATUS: begin
        read_data[STATUS_INIT_DONE] = i_init_done;
        read_data[STATUS_FATAL_LSB+:FATAL_W] = fatal_r;
        read_data[STATUS_CMD_LEVEL_LSB+:FIFO_LEVEL_W] = command_level;
        read_data[STATUS_CPL_LEVEL_LSB+:FIFO_LEVEL_W] = completion_level;
      end
      REG_CONTROL: read_data[CONTROL_SCRUB_ENABLE] = scrub_enable_r;
      REG_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status;
      REG_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_r;
      REG_RECORD_BASE_LO: read_data[REG_W-1:RECORD_BASE_LO_LSB] = record_base_lo_r;
      REG_RECORD_BASE_HI: read_data = record_base_hi_r;
      REG_CMD_FREE: read_data = REG_W'(FIFO_DEPTH) - REG_W'(command_level);
      REG_CPL_WORD0: read_data = completion_valid ? completion_head[REG_W-1:0] : '0;
      REG_CPL_WORD1: read_data = completion_valid ? completion_head[COMPLETION_W-1:REG_W] : '0;
      REG_CPL_COUNT: read_data = REG_W'(completion_level);
      REG_ECC_CORRECTED: read_data = counter_r[COUNT_ECC_CORRECTED];
      REG_ECC_UNCORRECTABLE: read_data = counter_r[COUNT_ECC_UNCORRECTABLE];
      REG_ECC_LAST: read_data = ecc_last_r;
      REG_CMD_ACCEPTED: read_data = counter_r[COUNT_CMD_ACCEPTED];
      REG_CMD_FAILED: read_data = counter_r[COUNT_CMD_FAILED];
      REG_CMD_OVERFLOW: read_data = counter_r[COUNT_CMD_OVERFLOW];
      REG_HOST_ERRORS: read_data = counter_r[COUNT_HOST_ERRORS];
      REG_FLIPS: read_data = counter_r[COUNT_FLIPS];
      REG_UNIT_LEAKS: read_data = counter_r[COUNT_UNIT_LEAKS];
      REG_FREE_SELECT: read_data[FREE_SELECT_W-1:0] = free_select_r;
      REG_FREE_COUNT: read_data = i_free_count;
      REG_DEFERRED_COUNT: read_data = i_deferred_count;
      REG_ECC_LOOKUP_CORRECTED: read_data = counter_r[COUNT_ECC_LOOKUP_CORRECTED];
      REG_ECC_LOOKUP_UNCORRECTABLE: read_data = counter_r[COUNT_ECC_LOOKUP_UNCORRECTABLE];
      REG_ECC_LOOKUP_LAST: read_data = ecc_lookup_last_r;
      default: begin
        if (command_word_hit(read_addr)) read_data = staged_command_r[REG_W*read_word+:REG_W];
      end
    endcase
  end

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_enable_r <= 1'b1;
      irq_enable_r <= '0;
      irq_sticky_r <= '0;
      irq_r <= 1'b0;
      record_base_lo_r <= '0;
      record_base_hi_r <= '0;
      staged_command_r <= '0;
      free_select_r <= '0;
      fatal_r <= '0;
      ecc_last_r <= '0;
      ecc_lookup_last_r <= '0;
      accepted_event_r <= 1'b0;
      failed_event_r <= 1'b0;
      host_error_event_r <= 1'b0;
      flip_event_r <= 1'b0;
      for (int unsigned i = 0; i < NUM_COUNTERS; i++) counter_r[i] <= '0;
    end else begin
      scrub_enable_r <= scrub_enable_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_sticky_r <= irq_sticky_nxt;
      irq_r <= irq_nxt;
      record_base_lo_r <= record_base_lo_nxt;
      record_base_hi_r <= record_base_hi_nxt;
      staged_command_r <= staged_command_nxt;
      free_select_r <= free_select_nxt;
      fatal_r <= fatal_nxt;
      ecc_last_r <= ecc_last_nxt;
      ecc_lookup_last_r <= ecc_lookup_last_nxt;
      accepted_event_r <= o_cmd_valid && i_cmd_ready;
      failed_event_r <= completion_push && (i_cpl.status != STATUS_OK);
      host_error_event_r <= i_host_error;
      flip_event_r <= i_flip;
      for (int unsigned i = 0; i < NUM_COUNTERS; i++) counter_r[i] <= counter_nxt[i];
    end
  end

  // outputs
  assign o_free_select = free_select_r;
  assign o_record_base = {record_base_hi_r, record_base_lo_r, {RECORD_BASE_LO_LSB{1'b0}}};
  assign o_scrub_enable = scrub_enable_r;

  // Gate the interrupt with the reset so that it is low in the first cycle of a reset, before the
  // register has cleared.
  assign o_irq = irq_r && i_rst_n;

  // assertions
`ifndef SYNTHESIS
  a_irq_follows_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (o_irq == $past(irq_nxt)));

  a_irq_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_irq);

  a_completion_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    irq_status[IRQ_COMPLETION] == (completion_level != '0));

  a_push_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !command_full);

  a_pop_never_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> completion_valid);

  a_overflow_answers_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow |-> write_error);

  a_fifo_levels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (command_level <= FIFO_LEVEL_W'(FIFO_DEPTH)) &&
      (completion_level <= FIFO_LEVEL_W'(FIFO_DEPTH)));

  a_uncorrectable_sets_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (uncorrectable_count_r != '0) |=> irq_sticky_r[IRQ_UNCORRECTABLE]);

  // lookup sources are connected in ascending memory number, which ECC_LOOKUP_LAST relies on
  logic lookup_order_ok;

  always_comb begin
    logic seen;
    logic [7:0] previous;
    lookup_order_ok = 1'b1;
    seen = 1'b0;
    previous = '0;
    for (int unsigned i = 0; i < ECC_SOURCES; i++) begin
      if (lookup_uncorrectable_flags[i]) begin
        if (seen && (ecc_r[i].memory <= previous)) lookup_order_ok = 1'b0;
        seen = 1'b1;
        previous = ecc_r[i].memory;
      end
    end
  end

  a_lookup_sources_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_order_ok);

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter_check
    logic [REG_W-1:0] value;
    logic [REG_W-1:0] next_value;
    logic cleared;

    assign value = counter_r[i];
    assign next_value = counter_nxt[i];
    assign cleared = write_valid && (write_addr == COUNTER_ADDR[i]);

    a_counter_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !cleared |-> (next_value >= value));
  end
`endif

endmodule
