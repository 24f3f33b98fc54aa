// ============================================================================
// tb_reg_tests.svh : register map, strobe, error and counter tests
// ============================================================================

// ==========================================================================
// Register map test against the C header
// ==========================================================================
localparam string REG_HEADER = "include/rp_tm_regs.h";
localparam int NUM_GROUPS = NUM_PORTS * CLASS_GROUPS;
localparam int ADDR_WORDS = 1 << (`RP_APB_ADDR_W - 2);

typedef enum int {
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_WO,
  ACCESS_CNT,
  ACCESS_W1C,
  ACCESS_LIVE
} access_e;

typedef struct {
  string           name;
  int              index;
  bit [15:0]       addr;
  access_e access;
  bit [31:0]       mask;
  bit [31:0]       reset;
} reg_entry_t;

rp_tb_regs_pkg::rp_reg_header                 header;
reg_entry_t                                   reg_map          [$];
int                                           reg_at           [int];
bit                           [         15:0] past_end         [$];

// Access phases and the events that meet them
longint                                       monitor_cycle;
longint                                       access_cycle;
longint                                       malformed_cycle;
int                                           malformed_events;
int                                           apply_pulses;
logic                         [NUM_PORTS-1:0] apply_value;
bit                                           apb_watch;
int                                           access_length;

always @(posedge clk) begin
  monitor_cycle++;
  if (rst_n) begin
    if (s_apb_psel && s_apb_penable) begin
      if (!s_apb_pready) begin
        if (access_length == 0) access_cycle = monitor_cycle;
        access_length++;
      end else begin
        if (apb_watch && access_length != 1)
          tb_error($sformatf("access to %h took %0d wait states", s_apb_paddr, access_length));
        access_length = 0;
      end
    end
    if (dut.evt_malformed) begin
      malformed_cycle = monitor_cycle;
      malformed_events++;
    end
    if (dut.cfg_apply != '0) begin
      apply_pulses++;
      apply_value = dut.cfg_apply;
    end
  end
end

// --------------------------------------------------------------------------
// Map from the header
// --------------------------------------------------------------------------
function automatic longint header_value(string name, longint fallback = -1);
  if (fallback >= 0 && !header.has(name)) return fallback;
  return header.value(name);
endfunction

function automatic longint header_offset(string name, int index, int field = -1);
  longint args[$];
  args.push_back(index);
  if (field >= 0) args.push_back(field);
  return header.call(name, args);
endfunction

function automatic void add_reg(string name, int index, longint addr, access_e access, longint mask,
                                longint reset);
  reg_entry_t entry;
  entry.name   = name;
  entry.index  = index;
  entry.addr   = addr[15:0];
  entry.access = access;
  entry.mask   = mask[31:0];
  entry.reset  = reset[31:0];
  if (addr < 0 || addr >= (1 << `RP_APB_ADDR_W) || addr % 4 != 0)
    tb_error($sformatf("header offset %h of %s[%0d] is not a word address", addr, name, index));
  else if (reg_at.exists(addr / 4))
    tb_error($sformatf(
             "%s[%0d] and %s share offset %h", name, index, reg_map[reg_at[addr/4]].name, addr));
  if ((reset & ~mask) != 0)
    tb_error($sformatf("%s[%0d] resets to %h outside its field %h", name, index, reset, mask));
  reg_at[addr/4] = reg_map.size();
  reg_map.push_back(entry);
endfunction

function automatic void add_block(string name, access_e access, longint mask, longint reset);
  add_reg(name, 0, header_value({"RP_TM_", name}), access, mask, reset);
endfunction

function automatic void add_array(string name, int count, access_e access, longint mask,
                                  longint reset);
  for (int i = 0; i < count; i++) begin
    add_reg(name, i, header_offset({"RP_TM_", name}, i), access, mask, reset);
  end
  past_end.push_back(16'(header_offset({"RP_TM_", name}, count)));
endfunction

string build_prefix = (BUILD == `RP_BUILD_B) ? "RP_TM_B_" : "RP_TM_A_";

// Reset value of the build under test, and a build-independent field
function automatic longint reset_of(string name, longint fallback = -1);
  return header_value({build_prefix, name}, fallback);
endfunction

function automatic longint field_of(string name);
  return header_value({"RP_TM_", name});
endfunction

function automatic longint sizes_field(string field);
  longint sizes = reset_of("SIZES");
  longint mask = header_value({"RP_TM_SIZES_", field, "_MASK"});
  return (sizes & mask) >> header_value({"RP_TM_SIZES_", field, "_SHIFT"});
endfunction

function automatic void build_reg_map();
  string calendar_name = {build_prefix, "CAL_RESET"};
  string fields[4] = '{"MIN", "HDRM", "XOFF", "XON"};
  longint calendar[$];
  longint cells_mask = field_of("CELLS_MASK");
  longint copy_mask = field_of("COPY_MASK");
  longint time_mask = field_of("WD_TIME_MASK");
  longint quantum_mask = field_of("QUANTUM_MASK");
  longint slot_mask = reset_of("CAL_PORT_MASK");
  longint port_bits = (longint'(1) << NUM_PORTS) - 1;
  longint sizes_mask;
  longint pg_mask = 0;
  longint ports;
  longint queues;
  longint groups;
  bit fields_match;
  int profiles = field_of("NUM_PROFILES");
  int slots = field_of("CAL_SLOTS");

  // Build sizes agree with the testbench
  ports  = reset_of("NUM_PORTS");
  queues = reset_of("QUEUES_PER_PORT");
  groups = reset_of("CLASS_GROUPS");
  if (ports != NUM_PORTS || queues != QUEUES_PER_PORT || groups != CLASS_GROUPS)
    tb_error($sformatf("header sizes of %s differ from the build", build_prefix));
  fields_match = sizes_field("PORTS") == ports;
  fields_match &= sizes_field("QUEUES") == queues;
  fields_match &= sizes_field("GROUPS") == groups;
  if (!fields_match)
    tb_error($sformatf("fields of %sSIZES differ from the header sizes", build_prefix));
  sizes_mask = field_of("SIZES_PORTS_MASK") | field_of("SIZES_QUEUES_MASK") |
      field_of("SIZES_GROUPS_MASK");
  for (int i = 0; i < `RP_NUM_PRIO; i++) begin
    longint args[$] = '{i};
    pg_mask |= header.call("RP_TM_PG_PROFILE_MASK", args);
  end

  // Block registers
  add_block("ID", ACCESS_RO, 32'hFFFF_FFFF, reset_of("ID"));
  add_block("SIZES", ACCESS_RO, sizes_mask, reset_of("SIZES"));
  add_block("LOSSLESS", ACCESS_RW, field_of("LOSSLESS_MASK"), reset_of("LOSSLESS"));
  add_block("SHARED_SIZE", ACCESS_RW, cells_mask, reset_of("SHARED_SIZE"));
  add_block("WD_CTRL", ACCESS_RW, field_of("WD_CTRL_ENABLE"), reset_of("WD_CTRL"));
  add_block("WD_DETECT", ACCESS_RW, time_mask, reset_of("WD_DETECT"));
  add_block("WD_RESTORE", ACCESS_RW, time_mask, reset_of("WD_RESTORE"));
  add_block("WD_TIMEBASE", ACCESS_RW, time_mask, reset_of("WD_TIMEBASE"));
  add_block("COPY_RESERVE", ACCESS_RW, copy_mask, reset_of("COPY_RESERVE"));
  add_block("COPY_XOFF", ACCESS_RW, copy_mask, reset_of("COPY_XOFF"));
  add_block("COPY_XON", ACCESS_RW, copy_mask, reset_of("COPY_XON"));
  add_block("CAL_LEN", ACCESS_RW, field_of("CAL_LEN_MASK"), reset_of("CAL_LEN"));
  add_block("APPLY", ACCESS_WO, port_bits, 0);
  add_block("MALFORMED_DROPS", ACCESS_CNT, 32'hFFFF_FFFF, 0);
  add_block("LOSSLESS_DROPS", ACCESS_CNT, 32'hFFFF_FFFF, 0);
  add_block("COPY_DROPS", ACCESS_CNT, 32'hFFFF_FFFF, 0);
  add_block("CREDIT_OVERFLOW", ACCESS_W1C, port_bits, 0);
  add_block("SHARED_USED", ACCESS_LIVE, cells_mask, 0);
  add_block("FREE_CELLS", ACCESS_LIVE, cells_mask, NUM_CELLS);

  // Profiles: a field the header gives no reset value resets to 0
  for (int i = 0; i < profiles; i++) begin
    for (int f = 0; f < 4; f++) begin
      if (header_value({"RP_TM_PROFILE_", fields[f]}) != f)
        tb_error($sformatf("RP_TM_PROFILE_%s is not field %0d", fields[f], f));
      add_reg("PROFILE", i * 4 + f, header_offset("RP_TM_PROFILE", i, f), ACCESS_RW, cells_mask,
              reset_of($sformatf("PROFILE%0d_%s", i, fields[f]), 0));
    end
  end
  past_end.push_back(16'(header_offset("RP_TM_PROFILE", profiles, 0)));

  // Per-queue-index priorities and the calendar
  for (int q = 0; q < QUEUES_PER_PORT; q++) begin
    longint reset = header_offset({build_prefix, "PRIO_MAP"}, q);
    add_reg("PRIO_MAP", q, header_offset("RP_TM_PRIO_MAP", q), ACCESS_RW, field_of("PRIO_MASK"),
            reset);
  end
  past_end.push_back(16'(header_offset("RP_TM_PRIO_MAP", QUEUES_PER_PORT)));

  header.list(calendar_name, calendar);
  if (calendar.size() != reset_of("CAL_LEN"))
    tb_error($sformatf("%s holds %0d slots", calendar_name, calendar.size()));
  for (int s = 0; s < slots; s++) begin
    longint reset = (s < calendar.size()) ? calendar[s] : 0;
    add_reg("CAL_SLOT", s, header_offset("RP_TM_CAL_SLOT", s), ACCESS_RW, slot_mask, reset);
  end
  past_end.push_back(16'(header_offset("RP_TM_CAL_SLOT", slots)));

  // Per-port, per-group and per-queue arrays
  add_array("PG_PROFILE", NUM_PORTS, ACCESS_RW, pg_mask, reset_of("PG_PROFILE"));
  add_array("G_QUANTUM", NUM_GROUPS, ACCESS_RW, quantum_mask, reset_of("QUANTUM"));
  add_array("Q_QUANTUM", NUM_QUEUES, ACCESS_RW, quantum_mask, reset_of("QUANTUM"));
  add_array("Q_ALPHA", NUM_QUEUES, ACCESS_RW, field_of("ALPHA_MASK"), reset_of("Q_ALPHA"));
  add_array("Q_MARK", NUM_QUEUES, ACCESS_RW, cells_mask, reset_of("Q_MARK"));
  add_array("Q_DROPS", NUM_QUEUES, ACCESS_CNT, 32'hFFFF_FFFF, 0);
  add_array("Q_MARKS", NUM_QUEUES, ACCESS_CNT, 32'hFFFF_FFFF, 0);
  add_array("Q_STORMS", NUM_QUEUES, ACCESS_CNT, 32'hFFFF_FFFF, 0);
  add_array("Q_RESTORES", NUM_QUEUES, ACCESS_CNT, 32'hFFFF_FFFF, 0);

  foreach (past_end[i])
  if (reg_at.exists(past_end[i] / 4))
    tb_error($sformatf("offset %h past the end of an array is mapped", past_end[i]));
endfunction

function automatic string reg_label(reg_entry_t entry);
  return $sformatf("%s[%0d] at %h", entry.name, entry.index, entry.addr);
endfunction

// --------------------------------------------------------------------------
// Accesses
// --------------------------------------------------------------------------
task automatic reg_write(reg_entry_t entry, logic [31:0] data, logic [3:0] strobe = 4'hf);
  logic [31:0] rdata;
  bit err, timeout;
  u_apb.access_strobed(1'b1, entry.addr, data, strobe, rdata, err, timeout);
  if (timeout || err)
    tb_error($sformatf(
             "write %h to %s: %s", data, reg_label(entry), timeout ? "timed out" : "PSLVERR"));
endtask

task automatic reg_expect(reg_entry_t entry, logic [31:0] expected, string phase);
  logic [31:0] rdata;
  bit err, timeout;
  u_apb.access_strobed(1'b0, entry.addr, 32'h0, 4'h0, rdata, err, timeout);
  if (timeout || err)
    tb_error($sformatf(
             "%s: read of %s %s", phase, reg_label(entry), timeout ? "timed out" : "got PSLVERR"));
  else if (rdata !== expected)
    tb_error($sformatf("%s: %s read %h, expected %h", phase, reg_label(entry), rdata, expected));
endtask

task automatic check_all_resets(string phase);
  int errors_before = tb_errors;
  foreach (reg_map[i]) reg_expect(reg_map[i], reg_map[i].reset, phase);
  $display("registers: %s, %0d registers read, %0d mismatches", phase, reg_map.size(),
           tb_errors - errors_before);
endtask

task automatic restore_rw();
  foreach (reg_map[i]) begin
    if (reg_map[i].access == ACCESS_RW) reg_write(reg_map[i], reg_map[i].reset);
  end
endtask

// --------------------------------------------------------------------------
// Read-write patterns
// --------------------------------------------------------------------------

// Pass 0 inverts the reset value. Each later pass writes one slice of the
// entry index, spread by an odd multiplier, so any two entries of an array
// differ in at least one pass even where the field is narrower than the index.
function automatic bit [31:0] pattern(reg_entry_t entry, int pass);
  int     width = $clog2({1'b0, entry.mask} + 1);
  longint slice;
  if (pass == 0) return ~entry.reset & entry.mask;
  slice = (entry.index >> ((pass - 1) * width)) & ((longint'(1) << width) - 1);
  return 32'((slice * 64'h9E37_79B1 + pass) & entry.mask);
endfunction

task automatic test_rw_patterns();
  int passes = 1;
  int errors_before = tb_errors;
  foreach (reg_map[i]) begin
    int width = $clog2({1'b0, reg_map[i].mask} + 1);
    int needed = 1 + ($clog2(reg_map[i].index + 1) + width - 1) / width;
    if (reg_map[i].access == ACCESS_RW && needed > passes) passes = needed;
  end

  for (int pass = 0; pass <= passes; pass++) begin
    bit all_ones = pass == passes;
    foreach (reg_map[i]) begin
      if (reg_map[i].access != ACCESS_RW) continue;
      reg_write(reg_map[i], all_ones ? 32'hFFFF_FFFF : pattern(reg_map[i], pass));
    end
    foreach (reg_map[i]) begin
      if (reg_map[i].access != ACCESS_RW) continue;
      reg_expect(reg_map[i], all_ones ? reg_map[i].mask : pattern(reg_map[i], pass), $sformatf(
                 "pattern pass %0d", pass));
    end
  end
  restore_rw();
  $display("registers: %0d pattern passes and all ones over every RW register, %0d mismatches",
           passes, tb_errors - errors_before);
endtask

// --------------------------------------------------------------------------
// Byte strobes on the first and last entry of every RW register
// --------------------------------------------------------------------------
task automatic test_strobes();
  int errors_before = tb_errors;
  foreach (reg_map[i]) begin
    reg_entry_t        entry = reg_map[i];
    bit                last = (i + 1 == reg_map.size()) || (reg_map[i+1].name != entry.name);
    logic       [31:0] base = 32'h5AC3_3CA5 & entry.mask;
    logic       [31:0] other = ~base & entry.mask;
    if (entry.access != ACCESS_RW || (entry.index != 0 && !last)) continue;
    for (int strobe = 0; strobe < 16; strobe++) begin
      logic [31:0] bytes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
      reg_write(entry, base);
      reg_write(entry, other, 4'(strobe));
      reg_expect(entry, ((base & ~bytes) | (other & bytes)) & entry.mask, $sformatf(
                 "strobes %4b", 4'(strobe)));
    end
    reg_write(entry, entry.reset);
  end
  $display("registers: 16 strobe patterns on each RW register, %0d mismatches",
           tb_errors - errors_before);
endtask

// --------------------------------------------------------------------------
// PSLVERR
// --------------------------------------------------------------------------
task automatic test_errors();
  int          errors_before = tb_errors;
  int          unmapped = 0;
  logic [31:0] rdata;
  bit err, timeout;

  // Read-only registers refuse writes and keep their value
  foreach (reg_map[i]) begin
    if (reg_map[i].access != ACCESS_RO && reg_map[i].access != ACCESS_LIVE) continue;
    u_apb.access_strobed(1'b1, reg_map[i].addr, ~reg_map[i].reset, 4'hf, rdata, err, timeout);
    if (timeout || !err)
      tb_error($sformatf("write to read-only %s gave no PSLVERR", reg_label(reg_map[i])));
    reg_expect(reg_map[i], reg_map[i].reset, "after a write to a read-only register");
  end

  // Counters, flags and APPLY take any write without an error
  foreach (reg_map[i]) begin
    if (!(reg_map[i].access inside {ACCESS_CNT, ACCESS_W1C, ACCESS_WO})) continue;
    reg_write(reg_map[i], 32'hFFFF_FFFF);
    reg_expect(reg_map[i], reg_map[i].reset, "after a write to a counter, flag or APPLY");
  end

  // Byte address bits [1:0] are ignored
  for (int low = 1; low < 4; low++) begin
    logic [15:0] addr = reg_map[0].addr | 16'(low);
    u_apb.access_strobed(1'b0, addr, 32'h0, 4'h0, rdata, err, timeout);
    if (timeout || err || rdata !== reg_map[0].reset)
      tb_error($sformatf("read of %h gave %h, PSLVERR %0b", addr, rdata, err));
  end

  // Every unmapped word, read and written
  for (int word = 0; word < ADDR_WORDS; word++) begin
    logic [15:0] addr = 16'(word * 4);
    if (reg_at.exists(word)) continue;
    unmapped++;
    u_apb.access_strobed(1'b0, addr, 32'h0, 4'h0, rdata, err, timeout);
    if (timeout || !err || rdata !== 32'h0)
      tb_error($sformatf("read of unmapped %h gave %h, PSLVERR %0b", addr, rdata, err));
    u_apb.access_strobed(1'b1, addr, 32'hFFFF_FFFF, 4'hf, rdata, err, timeout);
    if (timeout || !err) tb_error($sformatf("write to unmapped %h gave no PSLVERR", addr));
  end
  $display("registers: %0d unmapped words, %0d past array ends, %0d mismatches", unmapped,
           past_end.size(), tb_errors - errors_before);
endtask

// --------------------------------------------------------------------------
// APPLY
// --------------------------------------------------------------------------
task automatic apply_expect(logic [31:0] data, logic [3:0] strobe, logic [NUM_PORTS-1:0] ports);
  int pulses_before = apply_pulses;
  int pulses;
  reg_write(reg_map[reg_at[header_value("RP_TM_APPLY")/4]], data, strobe);
  wait_cycles(4);
  pulses = apply_pulses - pulses_before;
  if (pulses != ((ports == '0) ? 0 : 1))
    tb_error($sformatf("APPLY write %h, strobes %4b: %0d cycles of cfg_apply", data, strobe, pulses
             ));
  else if (pulses != 0 && apply_value != ports)
    tb_error($sformatf("APPLY write %h, strobes %4b: cfg_apply %h", data, strobe, apply_value));
endtask

task automatic test_apply();
  logic [NUM_PORTS-1:0] all = '1;
  int errors_before = tb_errors;
  reg_entry_t apply = reg_map[reg_at[header_value("RP_TM_APPLY")/4]];
  apply_expect(32'hFFFF_FFFF, 4'b0001, NUM_PORTS'(32'h0000_00FF));
  apply_expect(32'hFFFF_FFFF, 4'b0100, NUM_PORTS'(32'h00FF_0000));
  apply_expect(32'(all), 4'b1111, all);
  apply_expect(32'h0000_0000, 4'b1111, '0);
  apply_expect(32'hFFFF_FFFF, 4'b0000, '0);
  reg_expect(apply, 32'h0, "APPLY after writes");
  $display("registers: APPLY pulses and reads, %0d mismatches", tb_errors - errors_before);
endtask

// --------------------------------------------------------------------------
// Counters under traffic
// --------------------------------------------------------------------------

// A malformed request sent at swept offsets before an access to
// MALFORMED_DROPS, until one access meets the increment in its cycle
task automatic meet_malformed(bit write, output int met);
  reg_entry_t        counter = reg_map[reg_at[header_value("RP_TM_MALFORMED_DROPS")/4]];
  logic       [31:0] prior;
  logic       [31:0] seen;
  logic       [31:0] later;
  logic       [31:0] expected;
  longint            delta;
  longint            trial_cycle;
  longint            first_delta;
  longint            last_delta;
  int                events_before;
  int                events;
  bit err, timeout;
  met = 0;
  for (int offset = 0; offset < 24; offset++) begin
    logic [31:0] data = 32'h1111_1111 * offset;
    logic [ 3:0] strobe = (offset % 2 == 1) ? 4'h0 : 4'hf;
    u_apb.read(counter.addr, prior);
    events_before = malformed_events;
    push_raw(0, 0, 0, 32'd1 << 1, 0);
    wait_cycles(offset);
    u_apb.access_strobed(write, counter.addr, data, strobe, seen, err, timeout);
    trial_cycle = access_cycle;
    wait_cycles(40);
    u_apb.read(counter.addr, later);
    if (timeout || err) tb_error($sformatf("MALFORMED_DROPS access at offset %0d failed", offset));
    events = malformed_events - events_before;
    if (events != 1) begin
      tb_error($sformatf("%0d malformed events for one request", events));
      break;
    end
    delta = malformed_cycle - trial_cycle;
    if (delta == 0) met++;
    if (write) begin
      if (later !== ((delta > 0) ? 32'd1 : 32'd0))
        tb_error($sformatf("clear %0d cycles ahead of the increment left %0d", delta, later));
    end else begin
      expected = (delta < 0) ? prior + 1 : prior;
      if (seen !== expected)
        tb_error($sformatf(
                 "read %0d cycles ahead of the increment: %0d, not %0d", delta, seen, expected));
      if (later !== prior + 1)
        tb_error($sformatf("count %0d after one increment from %0d", later, prior));
    end
    if (offset == 0) first_delta = delta;
    last_delta = delta;
    if (delta < -2) break;
  end
  $display("registers: %s accesses %0d to %0d cycles ahead of the increment",
           write ? "clear" : "read", first_delta, last_delta);
endtask

task automatic test_counters();
  int         errors_before = tb_errors;
  int         src = 0;
  int         port = NUM_PORTS - 1;
  int         queue_index = 1;
  int         queue = port * QUEUES_PER_PORT + queue_index;
  int         read_met;
  int         clear_met;
  longint     drops_before;
  reg_entry_t shared_size = reg_map[reg_at[header_value("RP_TM_SHARED_SIZE")/4]];
  reg_entry_t malformed = reg_map[reg_at[header_value("RP_TM_MALFORMED_DROPS")/4]];
  reg_entry_t alpha = reg_map[reg_at[header_offset("RP_TM_Q_ALPHA", queue)/4]];
  reg_entry_t drops = reg_map[reg_at[header_offset("RP_TM_Q_DROPS", queue)/4]];

  // Malformed requests against reads, then against clearing writes
  meet_malformed(1'b0, read_met);
  meet_malformed(1'b1, clear_met);
  if (read_met == 0) tb_error("no read of MALFORMED_DROPS met an increment in its cycle");
  if (clear_met == 0) tb_error("no clear of MALFORMED_DROPS met an increment in its cycle");
  reg_write(malformed, 32'h0, 4'h0);
  reg_expect(malformed, 0, "MALFORMED_DROPS after a write without strobes");

  // A 10-cell lossy packet takes 2 shared cells, so with a pool of 100 and
  // alpha 1/16 its destination fails (0 + 10) * 16 <= 100 and it is dropped
  reg_write(shared_size, 100);
  model.cfg_shared_size = 100;
  reg_write(alpha, 0);
  model.cfg_q_alpha[queue] = 0;
  for (int round = 0; round < 2; round++) begin
    drops_before = drop_beats;
    push_raw(10 * 256, src, 0, 32'd1 << port, queue_index);
    wait_drained(20000);
    if (drop_beats != drops_before + 1) tb_error("the over-threshold packet was not dropped");
    foreach (reg_map[i]) begin
      if (reg_map[i].name != "Q_DROPS" && reg_map[i].name != "Q_MARKS") continue;
      reg_expect(reg_map[i], (reg_map[i].addr == drops.addr) ? 1 : 0, $sformatf(
                 "after drop %0d on queue %0d", round, queue));
    end
    if (round == 0) reg_write(drops, 32'h0, 4'h0);
    else reg_write(drops, 32'hFFFF_FFFF);
    reg_expect(drops, 0, "Q_DROPS after a write");
  end
  reg_write(shared_size, shared_size.reset);
  model.cfg_shared_size = shared_size.reset;
  reg_write(alpha, alpha.reset);
  model.cfg_q_alpha[queue] = alpha.reset;

  $display("registers: counters, %0d reads and %0d clears met an increment, %0d mismatches",
           read_met, clear_met, tb_errors - errors_before);
endtask

// --------------------------------------------------------------------------
// PPROT and read strobes
// --------------------------------------------------------------------------
task automatic test_prot_and_read_strobes();
  int                errors_before = tb_errors;
  int                unmapped_word = 0;
  reg_entry_t        shared_size = reg_map[reg_at[header_value("RP_TM_SHARED_SIZE")/4]];
  reg_entry_t        id = reg_map[0];
  logic       [31:0] rdata;
  bit err, timeout;

  while (reg_at.exists(unmapped_word)) unmapped_word++;
  for (int prot = 0; prot < 8; prot++) begin
    u_apb.prot_next   = 3'(prot);
    u_apb.read_strobe = 4'(2 * prot + 1);
    reg_write(shared_size, 32'(1000 + prot), 4'hf);
    reg_expect(shared_size, 32'(1000 + prot), $sformatf("PPROT %0d", prot));
    reg_expect(id, id.reset, $sformatf("PPROT %0d", prot));
    u_apb.access_strobed(1'b1, id.addr, 32'h0, 4'hf, rdata, err, timeout);
    if (timeout || !err) tb_error($sformatf("PPROT %0d: write to ID gave no PSLVERR", prot));
    u_apb.access_strobed(1'b0, 16'(unmapped_word * 4), 32'h0, 4'h0, rdata, err, timeout);
    if (timeout || !err || rdata !== 32'h0)
      tb_error($sformatf("PPROT %0d: unmapped read gave %h, PSLVERR %0b", prot, rdata, err));
  end
  reg_write(shared_size, shared_size.reset);

  // Every register once more with PPROT 7 and all strobes set on reads
  u_apb.prot_next   = 3'd7;
  u_apb.read_strobe = 4'hf;
  check_all_resets("PPROT 7 and strobes on reads");
  u_apb.prot_next   = 3'd0;
  u_apb.read_strobe = 4'h0;
  $display("registers: 8 PPROT values and strobes on reads, %0d mismatches",
           tb_errors - errors_before);
endtask

// --------------------------------------------------------------------------
// Accesses that meet a reset
// --------------------------------------------------------------------------
bit reset_watch;

always @(negedge clk) begin
  if (reset_watch && !rst_n && s_apb_pready) tb_error("PREADY high while rst_n is low");
end

// A write whose setup phase falls in reset completes after it with PSLVERR
// and no effect. The reset lasts either several cycles past the setup phase
// or ends right after it.
task automatic test_reset_access();
  int                errors_before = tb_errors;
  reg_entry_t        shared_size = reg_map[reg_at[header_value("RP_TM_SHARED_SIZE")/4]];
  logic       [31:0] rdata;
  bit err, timeout;

  apb_watch   = 0;
  reset_watch = 1;
  foreach (reg_map[i])
    if (reg_map[i].access == ACCESS_RW) reg_write(reg_map[i], ~reg_map[i].reset & reg_map[i].mask);
  for (int held = 6; held >= 0; held -= 6) begin
    rst_n_next <= 1'b0;
    rst_n      <= 1'b0;
    wait_cycles(3);
    reset_models();
    fork
      u_apb.access_strobed(1'b1, shared_size.addr, 32'(shared_size.reset + 1), 4'hf, rdata, err,
                           timeout);
      begin
        wait_cycles(held);
        rst_n_next <= 1'b1;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    if (timeout || !err)
      tb_error($sformatf(
               "write with its setup phase %0d cycles before reset ended: %s",
               held,
               timeout ? "timed out" : "no PSLVERR"
               ));
    reg_expect(shared_size, shared_size.reset, "after a write begun in reset");
    u_apb.expect_read(REG_ID, ID_VALUE);
  end
  check_all_resets("after resets with a write open");
  reset_watch = 0;
  access_length = 0;
  apb_watch = 1;
  $display("registers: writes begun in reset, %0d mismatches", tb_errors - errors_before);
endtask

task automatic test_registers();
  string path;
  watchdog_limit = cycle + 400000;
  if (!$value$plusargs("REG_HEADER=%s", path)) path = REG_HEADER;
  header = new();
  if (!header.load(path)) begin
    foreach (header.problems[i]) tb_error($sformatf("%s: %s", path, header.problems[i]));
    return;
  end
  build_reg_map();
  foreach (header.problems[i]) tb_error($sformatf("%s: %s", path, header.problems[i]));
  $display("registers: %0d definitions in %s, %0d registers mapped for build %0d",
           header.defs.size(), path, reg_map.size(), BUILD);
  if (tb_errors != 0) return;
  apb_watch = 1;

  check_all_resets("reset values");
  test_prot_and_read_strobes();
  test_rw_patterns();
  test_strobes();
  test_errors();
  test_apply();
  test_counters();

  // Traffic still flows, then every register is back at reset
  push_raw(300, 1, 0, 32'd1 << 0, 0);
  wait_drained(20000);
  check_all_resets("reset values at the end");
  test_reset_access();
  apb_watch = 0;
endtask

// ==========================================================================
// One drop per cycle on one queue
// ==========================================================================
localparam int DROP_LAG = 64;

// Drop beats per cycle, for the lower bound of a read under traffic
longint drop_history[$];

always @(posedge clk) begin
  drop_history.push_back(drop_beats);
  if (drop_history.size() > DROP_LAG) void'(drop_history.pop_front());
end

// A read under traffic holds at least the drops granted DROP_LAG cycles
// before it and at most the requests accepted before it
task automatic read_drops_bounded(int gq, longint base_beats, longint base_enq,
                                  output logic [31:0] value);
  longint low = drop_history[0] - base_beats;
  longint high;
  u_apb.read(REG_Q_DROPS + 16'(gq * 4), value);
  high = n_enq_hs - base_enq;
  if (value < low || value > high)
    tb_error($sformatf(
             "Q_DROPS[%0d] read %0d under traffic, bounds %0d to %0d", gq, value, low, high));
endtask

task automatic expect_queue_drops(int gq, longint expected, string phase);
  logic [31:0] value;
  for (int q = 0; q < NUM_QUEUES; q++) begin
    u_apb.read(REG_Q_DROPS + 16'(q * 4), value);
    if (q == gq && value != expected)
      tb_error($sformatf("%s: Q_DROPS[%0d] %0d, expected %0d", phase, q, value, expected));
    else if (q != gq && value != 0)
      tb_error($sformatf("%s: Q_DROPS[%0d] %0d without drops", phase, q, value));
  end
  $display("counter_drops: %s, Q_DROPS[%0d] expected %0d", phase, gq, expected);
endtask

task automatic push_drops(int count, int src, int port, int queue_index);
  for (int i = 0; i < count; i++) push_raw(64, src, 0, 32'd1 << port, queue_index);
endtask

// With no shared pool and a group minimum of 0, every request of the group
// is dropped on ingress, one per cycle
task automatic drop_setup(int src);
  logic [31:0] pg_value;
  set_shared_size(0);
  u_apb.read(REG_PG_PROFILE + 16'(src * 4), pg_value);
  pg_value[1:0] = 2'd2;
  u_apb.write(REG_PG_PROFILE + 16'(src * 4), pg_value);
  model.cfg_pg_prof[src*8] = 2;
endtask

task automatic test_counter_drops();
  int            src = 2;
  int            port = NUM_PORTS - 2;
  int            queue_index = 1;
  int            gq = port * QUEUES_PER_PORT + queue_index;
  int            total = 100000;
  longint        base_beats;
  longint        base_enq;
  longint        start;
  longint        cleared_low;
  longint        cleared_high;
  logic   [31:0] value;
  logic   [31:0] last = 0;
  real           rate;

  watchdog_limit = cycle + 3 * total + 400000;
  drop_setup(src);

  // 100,000 drops with reads under way
  base_beats = drop_beats;
  base_enq   = n_enq_hs;
  start      = cycle;
  push_drops(total, src, port, queue_index);
  while (drop_beats - base_beats < total && cycle - start < 2 * total) begin
    wait_cycles(200 + $urandom % 300);
    read_drops_bounded(gq, base_beats, base_enq, value);
    if (value < last) tb_error($sformatf("Q_DROPS[%0d] fell from %0d to %0d", gq, last, value));
    last = value;
  end
  rate = real'(drop_beats - base_beats) / real'(cycle - start);
  wait_drained(20000);
  $display("counter_drops: %0d drops in %0d cycles, %.4f per cycle", drop_beats - base_beats,
           cycle - start, rate);
  if (rate < 0.99) tb_error($sformatf("only %.4f drops per cycle", rate));
  if (model.q_drops_lo[gq] != total || model.q_drops_hi[gq] != total)
    tb_error($sformatf("model counts %0d to %0d drops", model.q_drops_lo[gq], model.q_drops_hi[gq]
             ));
  expect_queue_drops(gq, total, "after one drop per cycle");

  // A clear in the middle of 10,000 drops
  u_apb.write(REG_Q_DROPS + 16'(gq * 4), 32'h0);
  base_beats = drop_beats;
  base_enq   = n_enq_hs;
  push_drops(10000, src, port, queue_index);
  wait_cycles(3000 + $urandom % 2000);
  cleared_low = drop_history[0] - base_beats;
  u_apb.write(REG_Q_DROPS + 16'(gq * 4), 32'hFFFF_FFFF);
  cleared_high = n_enq_hs - base_enq;
  wait_drained(20000);
  u_apb.read(REG_Q_DROPS + 16'(gq * 4), value);
  $display("counter_drops: %0d counted after a clear that followed %0d to %0d drops", value,
           cleared_low, cleared_high);
  if (value < 10000 - cleared_high || value > 10000 - cleared_low)
    tb_error($sformatf("Q_DROPS[%0d] %0d after the clear", gq, value));

  // Reset under the drop stream, then an exact count again
  push_drops(total, src, port, queue_index);
  wait_cycles(20000);
  rst_n_next <= 1'b0;
  rst_n      <= 1'b0;
  wait_cycles(3);
  reset_models();
  rst_n_next <= 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  wait_cycles(2);
  expect_queue_drops(gq, 0, "after a reset under drops");
  drop_setup(src);
  push_drops(5000, src, port, queue_index);
  wait_drained(20000);
  expect_queue_drops(gq, 5000, "5000 drops after the reset");
endtask
