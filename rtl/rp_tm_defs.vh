// ============================================================================
// rp_tm_defs.vh : fixed field widths and constants
// ============================================================================
`ifndef RP_TM_DEFS_VH
// verilog_format: off
`define RP_TM_DEFS_VH
// verilog_format: on

// ----------------------------------------------------------------------------
// Packet and cell geometry
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_CELL_BYTES        256
`define RP_CELL_SHIFT        8
`define RP_MAX_LEN           9216
`define RP_MAX_CELLS         36
`define RP_LEN_W             14
`define RP_NCELL_W           6
`define RP_BYTES_W           9
// verilog_format: on

// ----------------------------------------------------------------------------
// Priorities and request fields
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_NUM_PRIO          8
`define RP_PRIO_W            3
`define RP_PG_W              3
`define RP_QUEUE_IN_W        4
// verilog_format: on

// ----------------------------------------------------------------------------
// Scheduler and admission configuration
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_CAL_SLOTS         64
`define RP_CAL_W             6
`define RP_QUANTUM_W         17
`define RP_DEFICIT_W         19
`define RP_ALPHA_W           3
`define RP_NUM_PROFILES      4
`define RP_PROF_W            2
`define RP_CREDIT_W          6
`define RP_CREDITS_PER_PORT  16
// verilog_format: on

// ----------------------------------------------------------------------------
// Watchdog
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_WD_TIME_W         16
`define RP_WD_BASE_W         16
// verilog_format: on

// ----------------------------------------------------------------------------
// Storage latencies
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_LINK_RD_LAT       2
`define RP_COPY_RD_LAT       2
// verilog_format: on

// ----------------------------------------------------------------------------
// Register bus
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_APB_ADDR_W        16
`define RP_APB_DATA_W        32
// verilog_format: on

// ----------------------------------------------------------------------------
// Builds
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_BUILD_A           0
`define RP_BUILD_B           1
`define RP_BUILD_FORMAL      2
// verilog_format: on

`endif
