// ============================================================================
// rp_csr_map.vh : register addresses and array bases
// ============================================================================
// Included inside a module body. Array bases are compared with the address
// bits above each array's index.

// ----------------------------------------------------------------------------
// Single registers
// ----------------------------------------------------------------------------
// verilog_format: off
localparam [`RP_APB_ADDR_W-1:0] ADDR_ID             = 16'h0000;
localparam [`RP_APB_ADDR_W-1:0] ADDR_SIZES          = 16'h0004;
localparam [`RP_APB_ADDR_W-1:0] ADDR_LOSSLESS       = 16'h0010;
localparam [`RP_APB_ADDR_W-1:0] ADDR_SHARED_SIZE    = 16'h0014;
localparam [`RP_APB_ADDR_W-1:0] ADDR_WD_CTRL        = 16'h0018;
localparam [`RP_APB_ADDR_W-1:0] ADDR_WD_DETECT      = 16'h001C;
localparam [`RP_APB_ADDR_W-1:0] ADDR_WD_RESTORE     = 16'h0020;
localparam [`RP_APB_ADDR_W-1:0] ADDR_WD_TIMEBASE    = 16'h0024;
localparam [`RP_APB_ADDR_W-1:0] ADDR_COPY_RESERVE   = 16'h0028;
localparam [`RP_APB_ADDR_W-1:0] ADDR_COPY_XOFF      = 16'h002C;
localparam [`RP_APB_ADDR_W-1:0] ADDR_COPY_XON       = 16'h0030;
localparam [`RP_APB_ADDR_W-1:0] ADDR_CAL_LEN        = 16'h0034;
localparam [`RP_APB_ADDR_W-1:0] ADDR_APPLY          = 16'h0038;
localparam [`RP_APB_ADDR_W-1:0] ADDR_MALFORMED      = 16'h0040;
localparam [`RP_APB_ADDR_W-1:0] ADDR_LOSSLESS_DROPS = 16'h0044;
localparam [`RP_APB_ADDR_W-1:0] ADDR_COPY_DROPS     = 16'h0048;
localparam [`RP_APB_ADDR_W-1:0] ADDR_CREDIT_OVF     = 16'h004C;
localparam [`RP_APB_ADDR_W-1:0] ADDR_SHARED_USED    = 16'h0050;
localparam [`RP_APB_ADDR_W-1:0] ADDR_FREE_CELLS     = 16'h0054;
// verilog_format: on

// ----------------------------------------------------------------------------
// Arrays
// ----------------------------------------------------------------------------
// verilog_format: off
localparam [9:0] BLOCK_PROFILE    = 10'h002;
localparam [7:0] PAGE_PRIO_MAP    = 8'h01;
localparam [7:0] PAGE_CAL_SLOT    = 8'h02;
localparam [5:0] BLOCK_PG_PROFILE = 6'h01;
localparam [4:0] BLOCK_G_QUANTUM  = 5'h01;
localparam [5:0] BLOCK_Q_QUANTUM  = 6'h04;
localparam [5:0] BLOCK_Q_ALPHA    = 6'h05;
localparam [5:0] BLOCK_Q_MARK     = 6'h06;
localparam [5:0] BLOCK_Q_DROPS    = 6'h08;
localparam [5:0] BLOCK_Q_MARKS    = 6'h09;
localparam [5:0] BLOCK_Q_STORMS   = 6'h0A;
localparam [5:0] BLOCK_Q_RESTORES = 6'h0B;
// verilog_format: on
