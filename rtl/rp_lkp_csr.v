// ============================================================================
// rp_lkp_csr.v : lookup APB4 slave, counters and error capture
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_csr #(
    parameter VRFS = 16,
    parameter TRIE_LEVELS = 11,
    parameter [32*`RP_LKP_MAX_TRIE-1:0] TRIE_DEPTHS = {
      32'd1280,
      32'd1024,
      32'd1280,
      32'd512,
      32'd256,
      32'd7168,
      32'd2560,
      32'd768,
      32'd256,
      32'd128,
      32'd64
    },
    parameter RESULT_DEPTH = 28672,
    parameter ACL_LEVELS = 8,
    parameter [32*`RP_LKP_MAX_ACL-1:0] ACL_DEPTHS = {
      32'd2560, 32'd1024, 32'd1024, 32'd1024, 32'd1024, 32'd512, 32'd256, 32'd64
    },
    parameter BUCKETS = 1024,
    parameter QUEUE_DEPTH = 4,
    parameter LATENCY = 38,
    parameter FIFO_DEPTH = 42
) (
    input  wire                             clk,
    input  wire                             rst_n,
    // Register bus
    input  wire                             s_apb_psel,
    input  wire                             s_apb_penable,
    input  wire                             s_apb_pwrite,
    // Bits 1:0 of the address and the protection type are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `RP_LKP_APB_ADDR_W-1:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   `RP_LKP_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                      3:0] s_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                      2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [   `RP_LKP_APB_DATA_W-1:0] s_apb_prdata,
    output wire                             s_apb_pready,
    output wire                             s_apb_pslverr,
    // Staging buffer, read data and command queue
    output wire                             stage_we,
    output wire [                      3:0] reg_wstrb,
    output wire [                      3:0] reg_index,
    output wire [   `RP_LKP_APB_DATA_W-1:0] reg_wdata,
    input  wire [   `RP_LKP_APB_DATA_W-1:0] stage_word,
    input  wire [   `RP_LKP_APB_DATA_W-1:0] read_word,
    output wire                             push_valid,
    input  wire                             push_ready,
    output wire [         `RP_LKP_OP_W-1:0] push_op,
    output wire [        `RP_LKP_RAM_W-1:0] push_ram,
    output wire [      `RP_LKP_TADDR_W-1:0] push_addr,
    input  wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    input  wire                             commit_queued,
    input  wire [                     31:0] done_count,
    // Standby root access
    input  wire                             root_ready,
    output wire                             root_we,
    output wire [                      6:0] root_sel,
    input  wire [   `RP_LKP_APB_DATA_W-1:0] root_rdata,
    // Status and events
    input  wire                             active_bank,
    input  wire [        `RP_LKP_SEQ_W-1:0] update_seq,
    input  wire                             evt_lookup,
    input  wire                             evt_command,
    input  wire                             evt_commit,
    input  wire                             evt_result,
    input  wire                             evt_route_miss,
    input  wire                             evt_acl_hit,
    input  wire                             evt_error,
    input  wire                             evt_error_side,
    input  wire [        `RP_LKP_ERR_W-1:0] evt_error_info,
    input  wire [        `RP_LKP_TAG_W-1:0] evt_error_tag
);

  // verilog_format: off
  localparam DATA_W   = `RP_LKP_APB_DATA_W;
  localparam ADDR_W   = `RP_LKP_APB_ADDR_W;
  localparam TADDR_W  = `RP_LKP_TADDR_W;
  localparam COUNT_W  = $clog2(QUEUE_DEPTH + 1);
  localparam COUNTERS = 6;

  localparam [31:0] ROUTES      = 2 * VRFS;
  localparam [31:0] BUILD_TRIE  = TRIE_LEVELS;
  localparam [31:0] BUILD_ACL   = ACL_LEVELS;
  localparam [31:0] BUILD_LAT   = LATENCY;
  localparam [31:0] BUILD_FIFO  = FIFO_DEPTH;
  localparam [31:0] BUILD_QUEUE = QUEUE_DEPTH;
  localparam [DATA_W-1:0] BUILD_VALUE = {
    4'd0, BUILD_QUEUE[3:0], BUILD_FIFO[7:0], BUILD_LAT[7:0], BUILD_ACL[3:0], BUILD_TRIE[3:0]
  };

  // Counter numbers, from offset 0x300
  localparam CNT_LOOKUPS  = 0;
  localparam CNT_MISSES   = 1;
  localparam CNT_ACL_HITS = 2;
  localparam CNT_ERRORS   = 3;
  localparam CNT_COMMANDS = 4;
  localparam CNT_COMMITS  = 5;

  localparam [ADDR_W-1:0] REG_ID         = `RP_LKP_REG_ID;
  localparam [ADDR_W-1:0] REG_BUILD      = `RP_LKP_REG_BUILD;
  localparam [ADDR_W-1:0] REG_STATUS     = `RP_LKP_REG_STATUS;
  localparam [ADDR_W-1:0] REG_CMD        = `RP_LKP_REG_CMD;
  localparam [ADDR_W-1:0] REG_CMD_DONE   = `RP_LKP_REG_CMD_DONE;
  localparam [ADDR_W-1:0] REG_STAGE      = `RP_LKP_REG_STAGE;
  localparam [ADDR_W-1:0] REG_RDATA      = `RP_LKP_REG_RDATA;
  localparam [ADDR_W-1:0] REG_RT_NODE    = `RP_LKP_REG_RT_NODE;
  localparam [ADDR_W-1:0] REG_RT_DEFAULT = `RP_LKP_REG_RT_DEFAULT;
  localparam [ADDR_W-1:0] REG_ACL_NODE   = `RP_LKP_REG_ACL_NODE;
  localparam [ADDR_W-1:0] REG_LOOKUPS    = `RP_LKP_REG_LOOKUPS;
  localparam [ADDR_W-1:0] REG_ERR_INFO   = `RP_LKP_REG_ERR_INFO;
  localparam [ADDR_W-1:0] REG_ERR_TAG    = `RP_LKP_REG_ERR_TAG;

  localparam [31:0] RAM_RESULT = {27'd0, `RP_LKP_RAM_RESULT};
  localparam [31:0] RAM_SLOT0  = {27'd0, `RP_LKP_RAM_SLOT0};
  localparam [31:0] RAM_ACL0   = {27'd0, `RP_LKP_RAM_ACL0};
  // verilog_format: on

  // Words of RAM number ram in this build, 0 for a number out of range
  function [31:0] ram_words;
    input integer ram;
    begin
      ram_words = 32'd0;
      if (ram < TRIE_LEVELS) ram_words = TRIE_DEPTHS[32*ram+:32];
      else if (ram == RAM_RESULT) ram_words = RESULT_DEPTH;
      else if (ram >= RAM_SLOT0 && ram < RAM_SLOT0 + `RP_LKP_SLOTS) ram_words = BUCKETS;
      else if (ram >= RAM_ACL0 && ram < RAM_ACL0 + ACL_LEVELS)
        ram_words = ACL_DEPTHS[32*(ram-RAM_ACL0)+:32];
    end
  endfunction

  // ==========================================================================
  // Bus control
  // ==========================================================================
  reg  [ADDR_W-3:0] word_reg;
  reg               setup_ok_reg;
  reg               pready_reg;
  reg               pslverr_reg;
  reg  [DATA_W-1:0] prdata_reg;
  wire              bus_setup;
  wire              bus_access;
  wire              bus_wait;
  wire              perform;
  wire              access_error;
  wire              write_ok;
  wire              read_ok;
  reg  [DATA_W-1:0] read_value;

  assign bus_setup = s_apb_psel & ~s_apb_penable;
  assign bus_access = rst_n & s_apb_psel & s_apb_penable & ~pready_reg;
  assign perform = bus_access & ~bus_wait;
  assign write_ok = perform & s_apb_pwrite & ~access_error;
  assign read_ok = perform & ~s_apb_pwrite & ~access_error;

  always @(posedge clk) begin
    if (!rst_n) word_reg <= {(ADDR_W - 2) {1'b0}};
    else if (bus_setup) word_reg <= s_apb_paddr[ADDR_W-1:2];
  end

  // Held from the setup phase to the end of the access, so an access phase
  // whose setup fell in reset is refused
  always @(posedge clk) begin
    if (!rst_n) setup_ok_reg <= 1'b0;
    else if (bus_setup) setup_ok_reg <= 1'b1;
    else if (perform) setup_ok_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) pready_reg <= 1'b0;
    else if (perform | pready_reg) pready_reg <= perform;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pslverr_reg <= 1'b0;
      prdata_reg  <= {DATA_W{1'b0}};
    end else if (perform) begin
      pslverr_reg <= access_error;
      prdata_reg  <= read_ok ? read_value : {DATA_W{1'b0}};
    end
  end

  assign s_apb_pready  = rst_n & pready_reg;
  assign s_apb_pslverr = rst_n & pready_reg & pslverr_reg;
  assign s_apb_prdata  = prdata_reg;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  wire              sel_id;
  wire              sel_build;
  wire              sel_status;
  wire              sel_cmd;
  wire              sel_done;
  wire              sel_stage;
  wire              sel_rdata;
  wire              sel_rt_node;
  wire              sel_rt_default;
  wire              sel_acl;
  wire              sel_root;
  wire              sel_counter;
  wire              sel_err_info;
  wire              sel_err_tag;
  wire              mapped;
  wire              read_only;
  wire [       2:0] counter_index;
  wire [ADDR_W-1:0] offset;

  assign offset = {word_reg, 2'b00};
  assign sel_id = offset == REG_ID;
  assign sel_build = offset == REG_BUILD;
  assign sel_status = offset == REG_STATUS;
  assign sel_cmd = offset == REG_CMD;
  assign sel_done = offset == REG_CMD_DONE;
  assign sel_stage = (offset[11:6] == REG_STAGE[11:6]) & (offset[5:2] < `RP_LKP_STAGE_WORDS);
  assign sel_rdata = (offset[11:6] == REG_RDATA[11:6]) & (offset[5:2] < `RP_LKP_STAGE_WORDS);
  assign sel_rt_node = (offset[11:7] == REG_RT_NODE[11:7]) & ({27'd0, offset[6:2]} < ROUTES);
  assign sel_rt_default = (offset[11:7] == REG_RT_DEFAULT[11:7]) & ({27'd0, offset[6:2]} < ROUTES);
  assign sel_acl = offset[11:4] == REG_ACL_NODE[11:4];
  assign sel_root = sel_rt_node | sel_rt_default | sel_acl;
  assign counter_index = offset[4:2];
  assign sel_counter = (offset[11:5] == REG_LOOKUPS[11:5]) & (counter_index < COUNTERS);
  assign sel_err_info = offset == REG_ERR_INFO;
  assign sel_err_tag = offset == REG_ERR_TAG;

  assign mapped = sel_id | sel_build | sel_status | sel_cmd | sel_done | sel_stage | sel_rdata |
      sel_root | sel_counter | sel_err_info | sel_err_tag;
  assign read_only = sel_id | sel_build | sel_status | sel_done | sel_rdata | sel_err_tag;

  // Register number (offset - 0x100) / 4 of a root register
  assign root_sel = {offset[9], offset[7:2]};
  assign reg_index = offset[5:2];

  // ==========================================================================
  // Command check
  // ==========================================================================
  wire    [ `RP_LKP_OP_W-1:0] cmd_op;
  wire    [`RP_LKP_RAM_W-1:0] cmd_ram;
  wire    [      TADDR_W-1:0] cmd_addr;
  reg                         cmd_in_range;
  wire                        cmd_refused;
  integer                     ram;

  assign cmd_op   = s_apb_pwdata[25:24];
  assign cmd_ram  = s_apb_pwdata[20:16];
  assign cmd_addr = s_apb_pwdata[TADDR_W-1:0];

  always @* begin
    cmd_in_range = 1'b0;
    for (ram = 0; ram < (1 << `RP_LKP_RAM_W); ram = ram + 1) begin
      if (cmd_ram == ram[`RP_LKP_RAM_W-1:0]) cmd_in_range = {16'd0, cmd_addr} < ram_words(ram);
    end
  end

  assign cmd_refused = (cmd_op == 2'd3) | ((cmd_op != `RP_LKP_OP_COMMIT) & ~cmd_in_range);

  // ==========================================================================
  // Errors and waits
  // ==========================================================================
  assign access_error = ~setup_ok_reg | ~mapped | (s_apb_pwrite & read_only) |
      (s_apb_pwrite & sel_cmd & cmd_refused);

  // A full queue holds a command, and a pending commit holds a root access
  assign bus_wait = ~access_error & ((s_apb_pwrite & sel_cmd & ~push_ready) |
                                     (sel_root & ~root_ready));

  // ==========================================================================
  // Write channels
  // ==========================================================================
  reg              stage_we_reg;
  reg              root_we_reg;
  reg              push_reg;
  reg [DATA_W-1:0] wdata_reg;
  reg [       3:0] wstrb_reg;

  // Writes leave from flops one cycle after the access. The address stays in
  // word_reg until the next setup phase, which is later still.
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_we_reg <= 1'b0;
      root_we_reg  <= 1'b0;
      push_reg     <= 1'b0;
    end else begin
      stage_we_reg <= write_ok & sel_stage;
      root_we_reg  <= write_ok & sel_root;
      push_reg     <= write_ok & sel_cmd;
    end
  end

  always @(posedge clk) begin
    if (write_ok) begin
      wdata_reg <= s_apb_pwdata;
      wstrb_reg <= s_apb_pstrb;
    end
  end

  // An access cut by reset before PREADY leaves nothing written, not even
  // the staging buffer, which keeps its contents through reset
  assign stage_we   = rst_n & stage_we_reg;
  assign root_we    = rst_n & root_we_reg;
  assign push_valid = rst_n & push_reg;
  assign reg_wdata  = wdata_reg;
  assign reg_wstrb  = wstrb_reg;
  assign push_op    = wdata_reg[25:24];
  assign push_ram   = wdata_reg[20:16];
  assign push_addr  = wdata_reg[TADDR_W-1:0];

  // ==========================================================================
  // Counters
  // ==========================================================================
  reg     [COUNTERS*DATA_W-1:0] count_reg;
  wire    [       COUNTERS-1:0] count_event;
  wire    [       COUNTERS-1:0] count_clear;
  integer                       counter;

  assign count_event[CNT_LOOKUPS]  = evt_lookup;
  assign count_event[CNT_MISSES]   = evt_result & evt_route_miss;
  assign count_event[CNT_ACL_HITS] = evt_result & evt_acl_hit;
  assign count_event[CNT_ERRORS]   = evt_result & evt_error;
  assign count_event[CNT_COMMANDS] = evt_command;
  assign count_event[CNT_COMMITS]  = evt_commit;

  genvar index;
  generate
    for (index = 0; index < COUNTERS; index = index + 1) begin : g_clear
      assign count_clear[index] = write_ok & sel_counter & (counter_index == index);
    end
  endgenerate

  // A clear wins over the increment of its own cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {(COUNTERS * DATA_W) {1'b0}};
    end else begin
      for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
        if (count_clear[counter]) count_reg[counter*DATA_W+:DATA_W] <= {DATA_W{1'b0}};
        else if (count_event[counter] && ~&count_reg[counter*DATA_W+:DATA_W])
          count_reg[counter*DATA_W+:DATA_W] <= count_reg[counter*DATA_W+:DATA_W] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Error capture
  // ==========================================================================
  reg                      err_valid_reg;
  reg                      err_side_reg;
  reg  [`RP_LKP_ERR_W-1:0] err_info_reg;
  reg  [`RP_LKP_TAG_W-1:0] err_tag_reg;
  wire                     err_flag;
  wire                     err_clear;
  wire [       DATA_W-1:0] err_info_word;

  assign err_flag  = evt_result & evt_error;
  assign err_clear = write_ok & sel_err_info;

  // A flagged result in the cycle of a clear is captured
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_side_reg  <= 1'b0;
      err_info_reg  <= {`RP_LKP_ERR_W{1'b0}};
      err_tag_reg   <= {`RP_LKP_TAG_W{1'b0}};
    end else if (err_flag & (err_clear | ~err_valid_reg)) begin
      err_valid_reg <= 1'b1;
      err_side_reg  <= evt_error_side;
      err_info_reg  <= evt_error_info;
      err_tag_reg   <= evt_error_tag;
    end else if (err_clear) begin
      err_valid_reg <= 1'b0;
      err_side_reg  <= 1'b0;
      err_info_reg  <= {`RP_LKP_ERR_W{1'b0}};
      err_tag_reg   <= {`RP_LKP_TAG_W{1'b0}};
    end
  end

  assign err_info_word = {
    err_info_reg[`RP_LKP_ERR_ADDR_LSB+:TADDR_W],
    8'd0,
    err_info_reg[`RP_LKP_ERR_LEVEL_LSB+:`RP_LKP_ERR_LEVEL_W],
    err_info_reg[`RP_LKP_ERR_KIND_LSB+:`RP_LKP_ERR_KIND_W],
    err_side_reg,
    err_valid_reg
  };

  // ==========================================================================
  // Read data
  // ==========================================================================
  wire [DATA_W-1:0] status_word;
  wire              commit_pending;
  reg  [DATA_W-1:0] count_read;

  // Pending until the cycle after the flip
  assign commit_pending = commit_queued | ~root_ready;

  always @* begin
    count_read = {DATA_W{1'b0}};
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
      if (counter_index == counter[2:0]) count_read = count_reg[counter*DATA_W+:DATA_W];
    end
  end

  assign status_word = {
    16'd0, update_seq, {(4 - COUNT_W) {1'b0}}, queue_count, 2'd0, commit_pending, active_bank
  };

  always @* begin
    read_value = {DATA_W{1'b0}};
    if (sel_id) read_value = `RP_LKP_ID_VALUE;
    if (sel_build) read_value = BUILD_VALUE;
    if (sel_status) read_value = status_word;
    if (sel_done) read_value = done_count;
    if (sel_stage) read_value = stage_word;
    if (sel_rdata) read_value = read_word;
    if (sel_root) read_value = root_rdata;
    if (sel_counter) read_value = count_read;
    if (sel_err_info) read_value = err_info_word;
    if (sel_err_tag) read_value = {{(DATA_W - `RP_LKP_TAG_W) {1'b0}}, err_tag_reg};
  end

endmodule
