// ============================================================================
// rp_tm_params.vh : widths derived from the build parameters
// ============================================================================
// Included inside a module body after its parameter list, which names
// NUM_PORTS, QUEUES_PER_PORT, CLASS_GROUPS, NUM_CELLS and COPY_ENTRIES.

// ----------------------------------------------------------------------------
// Counts
// ----------------------------------------------------------------------------
// verilog_format: off
localparam NUM_QUEUES      = NUM_PORTS * QUEUES_PER_PORT;
localparam NUM_GROUPS      = NUM_PORTS * CLASS_GROUPS;
localparam QUEUES_PER_GRP  = QUEUES_PER_PORT / CLASS_GROUPS;
localparam NUM_PG          = NUM_PORTS * `RP_NUM_PRIO;
localparam NC_QUEUE        = QUEUES_PER_PORT - 1;
// verilog_format: on

// ----------------------------------------------------------------------------
// Index widths
// ----------------------------------------------------------------------------
// verilog_format: off
localparam PORT_W          = $clog2(NUM_PORTS);
localparam DEST_W          = 1 << PORT_W;
localparam QID_W           = $clog2(QUEUES_PER_PORT);
localparam GQ_W            = $clog2(NUM_QUEUES);
localparam GRP_W           = (CLASS_GROUPS > 1) ? $clog2(CLASS_GROUPS) : 1;
localparam PGI_W           = $clog2(NUM_PG);
localparam CELL_W          = $clog2(NUM_CELLS);
localparam CNT_W           = CELL_W + 1;
localparam COPY_W          = $clog2(COPY_ENTRIES);
localparam COPY_CNT_W      = COPY_W + 1;
localparam ID_W            = (CELL_W > COPY_W) ? CELL_W : COPY_W;
localparam QBYTES_W        = CELL_W + `RP_CELL_SHIFT + 1;
localparam REFCNT_W        = PORT_W + 1;
// verilog_format: on

// ----------------------------------------------------------------------------
// Queue descriptor fields, LSB first
// ----------------------------------------------------------------------------
// verilog_format: off
localparam QD_MARK_BIT     = 0;
localparam QD_PG_LSB       = 1;
localparam QD_PORT_LSB     = QD_PG_LSB + `RP_PG_W;
localparam QD_LEN_LSB      = QD_PORT_LSB + PORT_W;
localparam QD_ID_LSB       = QD_LEN_LSB + `RP_LEN_W;
localparam QD_COPY_BIT     = QD_ID_LSB + ID_W;
localparam QD_W            = QD_COPY_BIT + 1;
// verilog_format: on

// ----------------------------------------------------------------------------
// Link word: next cell in [CELL_W-1:0], or the successor QD in a last cell
// ----------------------------------------------------------------------------
// verilog_format: off
localparam LINK_W          = QD_W;
// verilog_format: on
