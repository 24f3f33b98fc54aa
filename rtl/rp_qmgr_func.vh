// ============================================================================
// rp_qmgr_func.vh : queue manager helper functions
// ============================================================================
// Included inside a module body after rp_tm_params.vh. Each module of the
// queue manager uses some of these.

// ----------------------------------------------------------------------------
// Counts
// ----------------------------------------------------------------------------
// cells of a packet, ceil(len / 256)
function [`RP_NCELL_W-1:0] cells_of;
  input [`RP_LEN_W-1:0] len;
  begin
    cells_of = len[`RP_LEN_W-1:`RP_CELL_SHIFT] +
        {{(`RP_NCELL_W - 1) {1'b0}}, |len[`RP_CELL_SHIFT-1:0]};
  end
endfunction

function [CNT_W-1:0] widen_cells;
  input [`RP_NCELL_W-1:0] cells;
  begin
    widen_cells = {CNT_W{1'b0}};
    widen_cells[`RP_NCELL_W-1:0] = cells;
  end
endfunction

function [QBYTES_W-1:0] widen_len;
  input [`RP_LEN_W-1:0] len;
  begin
    widen_len = {QBYTES_W{1'b0}};
    widen_len[`RP_LEN_W-1:0] = len;
  end
endfunction

// count plus one (up) or minus one
function [CNT_W-1:0] count_step;
  input [CNT_W-1:0] count;
  input up;
  integer i;
  reg carry;
  begin
    carry = 1'b1;
    for (i = 0; i < CNT_W; i = i + 1) begin
      count_step[i] = count[i] ^ carry;
      carry = carry & (count[i] ~^ up);
    end
  end
endfunction

// sum of two counts
function [CNT_W-1:0] count_sum;
  input [CNT_W-1:0] left;
  input [CNT_W-1:0] right;
  integer i;
  reg carry;
  begin
    carry = 1'b0;
    for (i = 0; i < CNT_W; i = i + 1) begin
      count_sum[i] = left[i] ^ right[i] ^ carry;
      carry        = (left[i] & right[i]) | (carry & (left[i] ^ right[i]));
    end
  end
endfunction

// ----------------------------------------------------------------------------
// Queue vectors
// ----------------------------------------------------------------------------
// bit i is the OR of bits below i, built as a log-depth prefix
function [NUM_QUEUES-1:0] or_below;
  input [NUM_QUEUES-1:0] bits;
  integer span;
  begin
    or_below = bits << 1;
    for (span = 1; span < NUM_QUEUES; span = span * 2) begin
      or_below = or_below | (or_below << span);
    end
  end
endfunction

// the same prefix over two request vectors side by side
function [2*NUM_QUEUES-1:0] or_below_pair;
  input [2*NUM_QUEUES-1:0] bits;
  integer span;
  begin
    or_below_pair = bits << 1;
    for (span = 1; span < 2 * NUM_QUEUES; span = span * 2) begin
      or_below_pair = or_below_pair | (or_below_pair << span);
    end
  end
endfunction

function [NUM_QUEUES-1:0] first_set;
  input [NUM_QUEUES-1:0] bits;
  begin
    first_set = bits & ~or_below(bits);
  end
endfunction

function [GQ_W-1:0] encode;
  input [NUM_QUEUES-1:0] onehot;
  integer i;
  begin
    encode = {GQ_W{1'b0}};
    for (i = 0; i < NUM_QUEUES; i = i + 1) begin
      if (onehot[i]) encode = encode | i[GQ_W-1:0];
    end
  end
endfunction
