// ============================================================================
// rp_admit_copy.v : multicast copy pool check and count
// ============================================================================
`include "rp_tm_defs.vh"

module rp_admit_copy #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input wire clk,
    input wire rst_n,

    // copy releases
    input wire [1:0] cprel_count,

    // commit stage
    input  wire                 commit_live,
    input  wire                 commit_fire,
    input  wire                 commit_lossless,
    input  wire [NUM_PORTS-1:0] commit_adm,
    output wire                 copy_fail,
    output wire                 copy_xoff_set,
    output wire                 copy_xon,

    // configuration
    input wire [$clog2(COPY_ENTRIES):0] cfg_copy_reserve,
    input wire [$clog2(COPY_ENTRIES):0] cfg_copy_xoff,
    input wire [$clog2(COPY_ENTRIES):0] cfg_copy_xon
);

  // verilator lint_off UNUSEDPARAM
  // The shared width header defines more than this module uses.
  `include "rp_tm_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NCOPY_W = $clog2(NUM_PORTS + 1);
  localparam COPY_CMP_W = COPY_CNT_W + 2;
  localparam integer COPY_TOTAL_I = COPY_ENTRIES;
  localparam [COPY_CNT_W-1:0] COPY_TOTAL = COPY_TOTAL_I[COPY_CNT_W-1:0];

  integer i;
  genvar gk;

  reg [COPY_CNT_W-1:0] copies_used_reg;
  reg [COPY_CNT_W-1:0] copies_free_reg;
  reg [           1:0] cprel_count_reg;
  reg [COPY_CNT_W-1:0] reserve_level_reg;
  reg [COPY_CNT_W-1:0] xoff_level_reg;

  // ==========================================================================
  // Copy levels
  // ==========================================================================
  // The reserve and XOFF levels are taken a cycle late, so the copy check
  // starts from flops. A request in flight may see either value anyway.
  always @(posedge clk)
    if (!rst_n) begin
      reserve_level_reg <= {COPY_CNT_W{1'b0}};
      xoff_level_reg    <= {COPY_CNT_W{1'b0}};
    end else if ((reserve_level_reg != cfg_copy_reserve) | (xoff_level_reg != cfg_copy_xoff)) begin
      reserve_level_reg <= cfg_copy_reserve;
      xoff_level_reg    <= cfg_copy_xoff;
    end

  // ==========================================================================
  // Release capture
  // ==========================================================================
  always @(posedge clk)
    if (!rst_n) cprel_count_reg <= 2'd0;
    else if ((cprel_count != 2'd0) | (cprel_count_reg != 2'd0)) cprel_count_reg <= cprel_count;

  // ==========================================================================
  // Copy check
  // ==========================================================================
  reg [NCOPY_W-1:0] commit_copies;

  always @(*) begin
    commit_copies = {NCOPY_W{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      commit_copies = commit_copies + {{(NCOPY_W - 1) {1'b0}}, commit_adm[i]};
    end
  end

  wire commit_multi = (commit_copies > {{(NCOPY_W - 1) {1'b0}}, 1'b1});

  // Each compare is made for every possible copy count while the count is
  // still being added up, and the count then picks the result. The free count
  // is a register of its own, so the compares start from flops.
  wire [COPY_CMP_W-1:0] free_w = {2'b00, copies_free_reg};
  wire [NUM_PORTS:0] fit_lossless_by_count;
  wire [NUM_PORTS:0] fit_lossy_by_count;
  wire [NUM_PORTS:0] below_xoff_by_count;

  generate
    for (gk = 0; gk <= NUM_PORTS; gk = gk + 1) begin : g_count
      localparam integer COUNT_I = gk;
      localparam [COPY_CMP_W-1:0] COUNT = COUNT_I[COPY_CMP_W-1:0];
      reg [COPY_CMP_W-1:0] reserve_need_reg;

      // The reserve plus each count is a table kept in flops, rebuilt when
      // the reserve changes, so the lossy check is one compare.
      always @(posedge clk)
        if (!rst_n) reserve_need_reg <= COUNT;
        else if (reserve_level_reg != cfg_copy_reserve)
          reserve_need_reg <= {2'b00, cfg_copy_reserve} + COUNT;

      wire [COPY_CMP_W-1:0] xoff_need = {2'b00, xoff_level_reg} + COUNT;
      if (gk == 0) begin : g_zero
        assign fit_lossless_by_count[gk] = 1'b1;
      end else begin : g_more
        assign fit_lossless_by_count[gk] = (COUNT <= free_w);
      end
      assign fit_lossy_by_count[gk]  = (reserve_need_reg < free_w);
      assign below_xoff_by_count[gk] = (xoff_need > free_w);
    end
  endgenerate

  // The count picks its entry by an AND-OR select, so a count past the port
  // count, which cannot occur, still gives a defined result.
  reg copy_fit_lossless;
  reg copy_fit_lossy;
  reg copy_below_xoff;

  always @* begin
    copy_fit_lossless = 1'b0;
    copy_fit_lossy    = 1'b0;
    copy_below_xoff   = 1'b0;
    for (i = 0; i <= NUM_PORTS; i = i + 1) begin
      copy_fit_lossless = copy_fit_lossless |
          (fit_lossless_by_count[i] & (commit_copies == i[NCOPY_W-1:0]));
      copy_fit_lossy = copy_fit_lossy | (fit_lossy_by_count[i] & (commit_copies == i[NCOPY_W-1:0]));
      copy_below_xoff = copy_below_xoff |
          (below_xoff_by_count[i] & (commit_copies == i[NCOPY_W-1:0]));
    end
  end

  wire copy_ok = commit_lossless ? copy_fit_lossless : copy_fit_lossy;

  assign copy_fail     = commit_live & commit_multi & ~copy_ok;
  assign copy_xoff_set = commit_live & commit_multi & commit_lossless & copy_below_xoff;
  assign copy_xon      = (copies_free_reg > cfg_copy_xon);

  // ==========================================================================
  // Copy pool count
  // ==========================================================================
  wire copies_charged = commit_fire & commit_multi;
  wire [COPY_CNT_W-1:0] copies_rel = {{(COPY_CNT_W - 2) {1'b0}}, cprel_count_reg};
  wire [COPY_CNT_W-1:0] copies_add = {{(COPY_CNT_W - NCOPY_W) {1'b0}}, commit_copies};
  // Both sums are formed ahead of the late copy check, and an AND-OR select
  // keeps synthesis from sharing one adder behind it.
  wire [COPY_CNT_W-1:0] copies_kept = copies_used_reg - copies_rel;
  wire [COPY_CNT_W-1:0] copies_more = copies_used_reg + copies_add - copies_rel;
  wire [COPY_CNT_W-1:0] copies_next = ({COPY_CNT_W{copies_charged}} & copies_more) |
                                      ({COPY_CNT_W{~copies_charged}} & copies_kept);
  wire [COPY_CNT_W-1:0] free_kept = copies_free_reg + copies_rel;
  wire [COPY_CNT_W-1:0] free_less = copies_free_reg + copies_rel - copies_add;
  wire [COPY_CNT_W-1:0] free_next = ({COPY_CNT_W{copies_charged}} & free_less) |
                                    ({COPY_CNT_W{~copies_charged}} & free_kept);

  always @(posedge clk)
    if (!rst_n) begin
      copies_used_reg <= {COPY_CNT_W{1'b0}};
      copies_free_reg <= COPY_TOTAL;
    end else if (copies_charged | (cprel_count_reg != 2'd0)) begin
      copies_used_reg <= copies_next;
      copies_free_reg <= free_next;
    end

endmodule
