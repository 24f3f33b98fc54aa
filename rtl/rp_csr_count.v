// ============================================================================
// rp_csr_count.v : two per-queue counters with pending counts and RAM
// ============================================================================

module rp_csr_count #(
    parameter NUM_QUEUES  = 144,
    parameter FIRST_RATE  = 2,
    parameter SECOND_RATE = 1
) (
    clk,
    rst_n,
    first_inc,
    second_inc,
    read_en,
    read_queue,
    read_second,
    read_count,
    clear_en,
    clear_queue,
    clear_second
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  // The drain head needs at most one step per queue and one per segment to
  // come back to a queue, and register accesses cost it at most one cycle in
  // three, so a queue is drained at least once in every DRAIN_CYCLES cycles.
  // verilog_format: off
  localparam QUEUE_W       = $clog2(NUM_QUEUES);
  localparam COUNT_W       = 32;
  localparam WORD_W        = 2 * COUNT_W;
  localparam SEGMENT       = (NUM_QUEUES < 16) ? NUM_QUEUES : 16;
  localparam SEGMENTS      = (NUM_QUEUES + SEGMENT - 1) / SEGMENT;
  localparam SEGMENT_W     = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1;
  localparam PADDED        = SEGMENTS * SEGMENT;
  localparam DRAIN_STEPS   = NUM_QUEUES + SEGMENTS;
  localparam LAST_SEGMENT  = SEGMENTS - 1;
  localparam DRAIN_CYCLES  = (3 * DRAIN_STEPS + 1) / 2 + 1;
  localparam FIRST_INC_W   = $clog2(FIRST_RATE + 1);
  localparam SECOND_INC_W  = $clog2(SECOND_RATE + 1);
  localparam FIRST_PEND_W  = $clog2(FIRST_RATE * DRAIN_CYCLES + 1);
  localparam SECOND_PEND_W = $clog2(SECOND_RATE * DRAIN_CYCLES + 1);
  localparam ASK_PEND_W    = (FIRST_PEND_W > SECOND_PEND_W) ? FIRST_PEND_W : SECOND_PEND_W;
  localparam LOW_W         = ASK_PEND_W + 1;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // increments per queue
  input wire [NUM_QUEUES*FIRST_INC_W-1:0] first_inc;
  input wire [NUM_QUEUES*SECOND_INC_W-1:0] second_inc;

  // register read, requested in the setup phase, count in the next cycle
  input wire read_en;
  input wire [QUEUE_W-1:0] read_queue;
  input wire read_second;
  output wire [COUNT_W-1:0] read_count;

  // register clear, in the cycle of the access
  input wire clear_en;
  input wire [QUEUE_W-1:0] clear_queue;
  input wire clear_second;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  // Pending counts and written flags
  reg  [ FIRST_PEND_W-1:0] first_pending_reg  [0:NUM_QUEUES-1];
  reg  [SECOND_PEND_W-1:0] second_pending_reg [0:NUM_QUEUES-1];
  reg  [   NUM_QUEUES-1:0] first_written_reg;
  reg  [   NUM_QUEUES-1:0] second_written_reg;
  wire [   NUM_QUEUES-1:0] pending_mask;
  wire [       PADDED-1:0] padded_mask;
  reg  [      SEGMENT-1:0] segment_mask;
  wire [      SEGMENT-1:0] later_mask;
  reg  [      SEGMENT-1:0] later_prefix;
  wire [      SEGMENT-1:0] later_after;
  wire [              1:0] clear_pair;
  wire [              1:0] clear_at_head;
  wire [              1:0] clear_at_add;
  wire [              1:0] clear_at_write;
  wire [   NUM_QUEUES-1:0] clear_first_hit;
  wire [   NUM_QUEUES-1:0] clear_second_hit;
  wire [   NUM_QUEUES-1:0] drain_here;

  // Drain head (stage 0)
  reg  [    SEGMENT_W-1:0] segment_reg;
  wire [    SEGMENT_W-1:0] segment_next;
  reg  [   NUM_QUEUES-1:0] head_reg;
  wire [      SEGMENT-1:0] head_first;
  reg  [      SEGMENT-1:0] after_reg;
  wire [   NUM_QUEUES-1:0] head;
  reg  [      QUEUE_W-1:0] drain_queue;
  wire                     drain_active;
  wire                     drain_needs_read;
  wire                     drain_stall;
  wire                     drain_step;
  wire [              1:0] drain_kinds;
  reg  [ FIRST_PEND_W-1:0] drain_first;
  reg  [SECOND_PEND_W-1:0] drain_second;
  reg  [              1:0] drain_written;

  // Read port
  wire [   NUM_QUEUES-1:0] read_hit;
  reg  [ FIRST_PEND_W-1:0] ask_first;
  reg  [SECOND_PEND_W-1:0] ask_second;
  reg  [  FIRST_INC_W-1:0] ask_first_inc;
  reg  [ SECOND_INC_W-1:0] ask_second_inc;
  reg  [              1:0] ask_written;
  wire                     port_apb;
  wire                     port_drain;
  wire                     port_read;
  wire [      QUEUE_W-1:0] port_queue;
  wire [       WORD_W-1:0] ram_word;

  // Add stage (stage 1)
  reg  [      QUEUE_W-1:0] add_queue_reg;
  reg  [              1:0] add_kinds_reg;
  reg  [              1:0] add_read_reg;
  reg  [              1:0] add_from_write_reg;
  reg  [              1:0] add_from_wrote_reg;
  reg  [ FIRST_PEND_W-1:0] add_first_reg;
  reg  [SECOND_PEND_W-1:0] add_second_reg;
  wire [              1:0] add_kinds;
  wire [      COUNT_W-1:0] add_base_first;
  wire [      COUNT_W-1:0] add_base_second;
  wire [      COUNT_W-1:0] add_sum_first;
  wire [      COUNT_W-1:0] add_sum_second;

  // Write stage (stage 2)
  reg  [      QUEUE_W-1:0] write_queue_reg;
  reg  [              1:0] write_kinds_reg;
  reg  [      COUNT_W-1:0] write_first_reg;
  reg  [      COUNT_W-1:0] write_second_reg;
  wire [              1:0] write_kinds;

  // Write of the previous cycle, which a read in that cycle missed
  reg  [      COUNT_W-1:0] wrote_first_reg;
  reg  [      COUNT_W-1:0] wrote_second_reg;

  // Register read
  reg                      apb_second_reg;
  reg                      apb_read_reg;
  reg                      apb_from_write_reg;
  reg                      apb_from_wrote_reg;
  reg  [     ASK_PEND_W:0] apb_pending_reg;

  // ==========================================================================
  // Pending counts
  // ==========================================================================
  genvar q;
  generate
    for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_queue
      wire [ FIRST_INC_W-1:0] first_add = first_inc[q*FIRST_INC_W+:FIRST_INC_W];
      wire [SECOND_INC_W-1:0] second_add = second_inc[q*SECOND_INC_W+:SECOND_INC_W];
      wire                    first_en;
      wire                    second_en;

      localparam HOME = q / SEGMENT;

      assign clear_first_hit[q] = clear_en & ~clear_second & (clear_queue == q);
      assign clear_second_hit[q] = clear_en & clear_second & (clear_queue == q);
      assign read_hit[q] = (read_queue == q);

      // The head is kept one-hot per queue, so the drain muxes start at a flop
      // and not at the segment compare.
      always @(posedge clk) begin
        if (!rst_n) head_reg[q] <= 1'b0;
        else if (drain_step)
          head_reg[q] <= head_first[q%SEGMENT] & (segment_reg == HOME[SEGMENT_W-1:0]);
      end

      assign head[q] = head_reg[q];
      assign drain_here[q] = drain_step & head[q];

      // A clear drops the increment of its own cycle
      assign first_en = clear_first_hit[q] | drain_here[q] | (|first_add);
      assign second_en = clear_second_hit[q] | drain_here[q] | (|second_add);

      always @(posedge clk) begin
        if (!rst_n) first_pending_reg[q] <= {FIRST_PEND_W{1'b0}};
        else if (first_en)
          first_pending_reg[q] <= clear_first_hit[q] ? {FIRST_PEND_W{1'b0}} :
              drain_here[q] ? {{(FIRST_PEND_W - FIRST_INC_W) {1'b0}}, first_add} :
              first_pending_reg[q] + {{(FIRST_PEND_W - FIRST_INC_W) {1'b0}}, first_add};
      end

      always @(posedge clk) begin
        if (!rst_n) second_pending_reg[q] <= {SECOND_PEND_W{1'b0}};
        else if (second_en)
          second_pending_reg[q] <= clear_second_hit[q] ? {SECOND_PEND_W{1'b0}} :
              drain_here[q] ? {{(SECOND_PEND_W - SECOND_INC_W) {1'b0}}, second_add} :
              second_pending_reg[q] + {{(SECOND_PEND_W - SECOND_INC_W) {1'b0}}, second_add};
      end

      assign pending_mask[q] = (|first_pending_reg[q]) | (|second_pending_reg[q]);

      // A word half counts as written once its first drain reaches the RAM
      always @(posedge clk) begin
        if (!rst_n) first_written_reg[q] <= 1'b0;
        else if (clear_first_hit[q]) first_written_reg[q] <= 1'b0;
        else if (write_kinds[0] & (write_queue_reg == q)) first_written_reg[q] <= 1'b1;
      end

      always @(posedge clk) begin
        if (!rst_n) second_written_reg[q] <= 1'b0;
        else if (clear_second_hit[q]) second_written_reg[q] <= 1'b0;
        else if (write_kinds[1] & (write_queue_reg == q)) second_written_reg[q] <= 1'b1;
      end
    end
  endgenerate

  // ==========================================================================
  // Drain head
  // ==========================================================================
  // The head moves to the next queue with a pending count, one per cycle. It
  // holds for a register read in its setup phase only if it needs the read
  // port itself. The search is split into segments of 16 queues to keep
  // this loop short, and a segment with nothing more pending costs the head
  // one step to leave.
  integer i;

  generate
    if (PADDED > NUM_QUEUES) begin : g_pad
      assign padded_mask = {{(PADDED - NUM_QUEUES) {1'b0}}, pending_mask};
    end else begin : g_nopad
      assign padded_mask = pending_mask;
    end
  endgenerate

  always @(*) begin
    segment_mask = {SEGMENT{1'b0}};
    for (i = 0; i < SEGMENTS; i = i + 1)
    if (segment_reg == i[SEGMENT_W-1:0]) segment_mask = padded_mask[i*SEGMENT+:SEGMENT];
  end

  assign later_mask = segment_mask & after_reg;

  always @(*) begin
    later_prefix[0] = later_mask[0];
    for (i = 1; i < SEGMENT; i = i + 1) later_prefix[i] = later_prefix[i-1] | later_mask[i];
  end

  assign later_after = later_prefix << 1;
  assign head_first = later_mask & ~later_after;
  assign segment_next = (segment_reg == LAST_SEGMENT[SEGMENT_W-1:0]) ? {SEGMENT_W{1'b0}} :
      segment_reg + 1'b1;

  // No head after reset or after a segment change, so every queue of the
  // segment counts as after it
  always @(posedge clk) begin
    if (!rst_n) begin
      segment_reg <= {SEGMENT_W{1'b0}};
      after_reg   <= {SEGMENT{1'b1}};
    end else if (drain_step) begin
      if (|later_mask) begin
        after_reg <= later_after;
      end else begin
        segment_reg <= segment_next;
        after_reg   <= {SEGMENT{1'b1}};
      end
    end
  end

  always @(*) begin
    drain_first   = {FIRST_PEND_W{1'b0}};
    drain_second  = {SECOND_PEND_W{1'b0}};
    drain_written = 2'b00;
    for (i = 0; i < NUM_QUEUES; i = i + 1) begin
      drain_first = drain_first | (first_pending_reg[i] & {FIRST_PEND_W{head[i]}});
      drain_second = drain_second | (second_pending_reg[i] & {SECOND_PEND_W{head[i]}});
      drain_written = drain_written |
          ({second_written_reg[i], first_written_reg[i]} & {2{head[i]}});
    end
  end

  always @(*) begin
    drain_queue = {QUEUE_W{1'b0}};
    for (i = 0; i < NUM_QUEUES; i = i + 1)
    drain_queue = drain_queue | (i[QUEUE_W-1:0] & {QUEUE_W{head[i]}});
  end

  assign drain_active = rst_n & (|pending_mask);
  assign drain_needs_read = |({|drain_second, |drain_first} & drain_written);
  assign drain_stall = read_en & drain_needs_read;
  assign drain_step = drain_active & ~drain_stall;
  assign drain_kinds = {|drain_second, |drain_first} & {2{drain_step}};

  // ==========================================================================
  // Read port
  // ==========================================================================
  // A register read takes the port in its setup phase, and only where the
  // half it asks for has been written.
  always @(*) begin
    ask_first      = {FIRST_PEND_W{1'b0}};
    ask_second     = {SECOND_PEND_W{1'b0}};
    ask_first_inc  = {FIRST_INC_W{1'b0}};
    ask_second_inc = {SECOND_INC_W{1'b0}};
    ask_written    = 2'b00;
    for (i = 0; i < NUM_QUEUES; i = i + 1) begin
      ask_first = ask_first | (first_pending_reg[i] & {FIRST_PEND_W{read_hit[i]}});
      ask_second = ask_second | (second_pending_reg[i] & {SECOND_PEND_W{read_hit[i]}});
      ask_first_inc = ask_first_inc |
          (first_inc[i*FIRST_INC_W+:FIRST_INC_W] & {FIRST_INC_W{read_hit[i]}});
      ask_second_inc = ask_second_inc |
          (second_inc[i*SECOND_INC_W+:SECOND_INC_W] & {SECOND_INC_W{read_hit[i]}});
      ask_written = ask_written |
          ({second_written_reg[i], first_written_reg[i]} & {2{read_hit[i]}});
    end
  end

  assign port_apb   = rst_n & read_en & (read_second ? ask_written[1] : ask_written[0]);
  assign port_drain = drain_step & drain_needs_read;
  assign port_read  = port_apb | port_drain;
  assign port_queue = read_en ? read_queue : drain_queue;

  rp_csr_ram #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk       (clk),
      .read_en   (port_read),
      .read_addr (port_queue),
      .read_data (ram_word),
      .write_en  (rst_n & (|write_kinds_reg)),
      .write_addr(write_queue_reg),
      .write_data({write_second_reg, write_first_reg}),
      .write_mask({{COUNT_W{write_kinds_reg[1]}}, {COUNT_W{write_kinds_reg[0]}}})
  );

  // ==========================================================================
  // Drain pipeline
  // ==========================================================================
  // Saturating add of a pending amount. The upper bits only take the carry,
  // so their increment is built beside the low add rather than after it.
  function [COUNT_W-1:0] count_add;
    input [COUNT_W-1:0] base;
    input [LOW_W-1:0] amount;
    reg [LOW_W:0] low;
    reg [COUNT_W-LOW_W-1:0] high_next;
    begin
      low = {1'b0, base[LOW_W-1:0]} + {1'b0, amount};
      high_next = base[COUNT_W-1:LOW_W] + 1'b1;
      if (!low[LOW_W]) count_add = {base[COUNT_W-1:LOW_W], low[LOW_W-1:0]};
      else if (&base[COUNT_W-1:LOW_W]) count_add = {COUNT_W{1'b1}};
      else count_add = {high_next, low[LOW_W-1:0]};
    end
  endfunction

  // Clears cancel a drain of the same counter in every stage
  assign clear_pair = {clear_en & clear_second, clear_en & ~clear_second};
  assign clear_at_head = clear_pair & {2{clear_queue == drain_queue}};
  assign clear_at_add = clear_pair & {2{clear_queue == add_queue_reg}};
  assign clear_at_write = clear_pair & {2{clear_queue == write_queue_reg}};

  // Stage 0 to 1
  always @(posedge clk) begin
    if (!rst_n) add_kinds_reg <= 2'b00;
    else if ((|drain_kinds) | (|add_kinds_reg)) add_kinds_reg <= drain_kinds & ~clear_at_head;
  end

  // The stages ahead become the write and wrote stages in the next cycle, so
  // the forwarding compares are made here.
  always @(posedge clk) begin
    if (|drain_kinds) begin
      add_queue_reg      <= drain_queue;
      add_read_reg       <= drain_written & {2{port_drain}};
      add_from_write_reg <= add_kinds & {2{add_queue_reg == drain_queue}};
      add_from_wrote_reg <= write_kinds & {2{write_queue_reg == drain_queue}};
      add_first_reg      <= drain_first;
      add_second_reg     <= drain_second;
    end
  end

  assign add_kinds = add_kinds_reg & ~clear_at_add;

  // Stage 1 to 2
  assign add_base_first = add_from_write_reg[0] ? write_first_reg :
      add_from_wrote_reg[0] ? wrote_first_reg :
      add_read_reg[0] ? ram_word[COUNT_W-1:0] : {COUNT_W{1'b0}};
  assign add_base_second = add_from_write_reg[1] ? write_second_reg :
      add_from_wrote_reg[1] ? wrote_second_reg :
      add_read_reg[1] ? ram_word[WORD_W-1:COUNT_W] : {COUNT_W{1'b0}};
  assign add_sum_first = count_add(
      add_base_first, {{(LOW_W - FIRST_PEND_W) {1'b0}}, add_first_reg}
  );
  assign add_sum_second = count_add(
      add_base_second, {{(LOW_W - SECOND_PEND_W) {1'b0}}, add_second_reg}
  );

  always @(posedge clk) begin
    if (!rst_n) write_kinds_reg <= 2'b00;
    else if ((|add_kinds) | (|write_kinds_reg)) write_kinds_reg <= add_kinds;
  end

  always @(posedge clk) begin
    if (|add_kinds) begin
      write_queue_reg  <= add_queue_reg;
      write_first_reg  <= add_sum_first;
      write_second_reg <= add_sum_second;
    end
  end

  // Stage 2 writes. A clear in this cycle does not stop the RAM write, to keep
  // the bus decode off the macro pins. The counter's written flag is cleared
  // instead, so the word is never read.
  assign write_kinds = write_kinds_reg & ~clear_at_write;

  // The wrote stage loads even when a clear cancels the write, to keep the
  // bus decode off its enables. Its word is then never forwarded, because
  // the forward flags are formed from the cancelled kinds.
  always @(posedge clk) begin
    if (|write_kinds_reg) begin
      wrote_first_reg  <= write_first_reg;
      wrote_second_reg <= write_second_reg;
    end
  end

  // ==========================================================================
  // Register read
  // ==========================================================================
  // The pending count and the increment of the setup cycle are summed in
  // that cycle. A drain that starts in the same cycle takes exactly that
  // pending count, so the sum also covers it. Drains already under way are
  // found in the stages that reach the write and wrote stages one cycle
  // later, so the access cycle holds only a select and the add.
  wire [           1:0] ask_kind;
  wire [ASK_PEND_W-1:0] ask_pending;
  wire [ASK_PEND_W-1:0] ask_inc;
  wire [  ASK_PEND_W:0] ask_sum;
  wire [   COUNT_W-1:0] apb_ram;
  wire [   COUNT_W-1:0] apb_write;
  wire [   COUNT_W-1:0] apb_wrote;
  wire [   COUNT_W-1:0] apb_base;

  assign ask_kind = {read_second, ~read_second};
  assign ask_pending = read_second ? {{(ASK_PEND_W - SECOND_PEND_W) {1'b0}}, ask_second} :
      {{(ASK_PEND_W - FIRST_PEND_W) {1'b0}}, ask_first};
  assign ask_inc = read_second ? {{(ASK_PEND_W - SECOND_INC_W) {1'b0}}, ask_second_inc} :
      {{(ASK_PEND_W - FIRST_INC_W) {1'b0}}, ask_first_inc};
  assign ask_sum = {1'b0, ask_pending} + {1'b0, ask_inc};

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_second_reg  <= 1'b0;
      apb_pending_reg <= {(ASK_PEND_W + 1) {1'b0}};
    end else if (read_en) begin
      apb_second_reg  <= read_second;
      apb_pending_reg <= ask_sum;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_read_reg       <= 1'b0;
      apb_from_write_reg <= 1'b0;
      apb_from_wrote_reg <= 1'b0;
    end else if (read_en | apb_read_reg | apb_from_write_reg | apb_from_wrote_reg) begin
      apb_read_reg <= port_apb;
      apb_from_write_reg <= read_en & (|(add_kinds & ask_kind)) & (add_queue_reg == read_queue);
      apb_from_wrote_reg <= read_en & (|(write_kinds & ask_kind)) & (write_queue_reg == read_queue);
    end
  end

  assign apb_ram = apb_second_reg ? ram_word[WORD_W-1:COUNT_W] : ram_word[COUNT_W-1:0];
  assign apb_write = apb_second_reg ? write_second_reg : write_first_reg;
  assign apb_wrote = apb_second_reg ? wrote_second_reg : wrote_first_reg;
  assign apb_base = apb_from_write_reg ? apb_write : apb_from_wrote_reg ? apb_wrote :
      apb_read_reg ? apb_ram : {COUNT_W{1'b0}};
  assign read_count = count_add(apb_base, apb_pending_reg);

endmodule
