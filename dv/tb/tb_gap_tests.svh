// ============================================================================
// tb_gap_tests.svh : bus noise, credit overflow meets, small watchdog
// ============================================================================

localparam bit [15:0] GAP_CREDIT_OVERFLOW = 16'h004C;
localparam realtime GAP_DRIVE_DELAY = 200ps;

// ============================================================================
// Cycle-level bus driver
// ============================================================================
// The test drives the master's outputs itself, one rising edge at a time, so
// that PADDR, PWRITE, PWDATA, PSTRB and PPROT can change in every cycle the
// APB4 protocol allows. Drives change 200 ps after a rising edge and the
// slave's outputs are taken at the falling edge, as in rp_tb_apb.
int bus_transfers;
int bus_after_noise;
int bus_back_to_back;
int bus_noise_mapped;

typedef struct {
  bit          write;
  logic [15:0] addr;
  logic [31:0] wdata;
  logic [3:0]  strobe;
  logic [2:0]  prot;
} bus_op_t;

task automatic bus_align();
  @(posedge clk);
  #(GAP_DRIVE_DELAY);
endtask

// One rising edge with the drives set by the caller
task automatic bus_cycle(output logic ready, output logic [31:0] rdata, output logic err);
  @(negedge clk);
  ready = s_apb_pready;
  rdata = s_apb_prdata;
  err   = s_apb_pslverr;
  bus_align();
endtask

function automatic logic [15:0] noise_addr();
  if ($urandom % 4 != 0) begin
    bus_noise_mapped++;
    return reg_map[$urandom%reg_map.size()].addr | 16'($urandom % 4);
  end
  return 16'($urandom);
endfunction

// Idle cycles, with every payload signal changed in each when noise is set
task automatic bus_idle(int cycles, bit noise);
  logic ready, err;
  logic [31:0] data;
  for (int i = 0; i < cycles; i++) begin
    u_apb.psel    = 1'b0;
    u_apb.penable = 1'b0;
    if (noise) begin
      u_apb.paddr  = noise_addr();
      u_apb.pwrite = 1'($urandom);
      u_apb.pwdata = $urandom;
      u_apb.pstrb  = 4'($urandom);
      u_apb.pprot  = 3'($urandom);
    end
    bus_cycle(ready, data, err);
  end
endtask

// Setup phase and two access cycles. PREADY must be low in the first access
// cycle and high in the second. A read drives PSTRB low and any PWDATA.
task automatic bus_transfer(bus_op_t op, output logic [31:0] rdata, output bit err);
  logic ready, error_bit;
  logic [31:0] data;
  if (u_apb.psel) bus_back_to_back++;
  else bus_after_noise++;
  u_apb.psel    = 1'b1;
  u_apb.penable = 1'b0;
  u_apb.pwrite  = op.write;
  u_apb.paddr   = op.addr;
  u_apb.pwdata  = op.wdata;
  u_apb.pstrb   = op.write ? op.strobe : 4'h0;
  u_apb.pprot   = op.prot;
  bus_cycle(ready, data, error_bit);

  u_apb.penable = 1'b1;
  bus_cycle(ready, data, error_bit);
  if (ready) tb_error($sformatf("access to %h ended without its wait state", op.addr));
  bus_cycle(ready, rdata, error_bit);
  err = error_bit;
  if (!ready) begin
    tb_error($sformatf("access to %h had no PREADY in its second access cycle", op.addr));
    for (int i = 0; i < 16 && !ready; i++) bus_cycle(ready, rdata, error_bit);
  end
  u_apb.penable = 1'b0;
  bus_transfers++;
endtask

// ============================================================================
// Register decode under address noise
// ============================================================================
// Every mapped register has an expected value from the register map: RW
// registers follow their writes and strobes, counters hold the malformed drops
// made before the noise and clear on any write, and the rest keep their reset
// value. The bus changes PADDR, PWRITE, PWDATA, PSTRB and PPROT in every idle
// cycle, mostly to mapped addresses, and transfers run back to back or after
// gaps of one to five cycles.
logic [31:0] decode_value[$];

function automatic bit [31:0] strobe_bytes(logic [3:0] strobe);
  return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
endfunction

// Write data that keeps the calendar usable: a length of 1 to 64 and real ports
function automatic logic [31:0] decode_data(reg_entry_t entry);
  logic [31:0] data = $urandom;
  if (entry.name == "CAL_LEN") data[7:0] = 8'(1 + $urandom % 64);
  if (entry.name == "CAL_SLOT") data[7:0] = 8'($urandom % NUM_PORTS);
  return data;
endfunction

task automatic decode_check(reg_entry_t entry, int index, bus_op_t op, logic [31:0] rdata, bit err,
                            inout int mismatches);
  bit          expect_err = op.write && entry.access inside {ACCESS_RO, ACCESS_LIVE};
  logic [31:0] bytes = strobe_bytes(op.strobe);
  if (err != expect_err) begin
    mismatches++;
    tb_error($sformatf(
             "%s %s: PSLVERR %0b", op.write ? "write to" : "read of", reg_label(entry), err));
  end
  if (!op.write) begin
    if (rdata !== decode_value[index]) begin
      string label = reg_label(entry);
      mismatches++;
      tb_error($sformatf(
               "read of %s as %h gave %h, expected %h", label, op.addr, rdata, decode_value[index]
               ));
    end
    return;
  end
  case (entry.access)
    ACCESS_RW:
    decode_value[index] = ((decode_value[index] & ~bytes) | (op.wdata & bytes)) & entry.mask;
    ACCESS_CNT: decode_value[index] = 0;
    ACCESS_W1C: decode_value[index] = decode_value[index] & ~(op.wdata & bytes);
    default: ;
  endcase
endtask

task automatic decode_full_check(string phase);
  int errors_before = tb_errors;
  foreach (reg_map[i]) reg_expect(reg_map[i], decode_value[i], phase);
  $display("apb_decode: %s, %0d registers read, %0d mismatches", phase, reg_map.size(),
           tb_errors - errors_before);
endtask

task automatic test_apb_decode(int transfers);
  string        path = REG_HEADER;
  int           malformed = 5 + $urandom % 12;
  int           mismatches = 0;
  int           unmapped = 0;
  int           previous = 0;
  logic  [31:0] rdata;
  bit           err;

  watchdog_limit = cycle + 400000;
  header = new();
  if (!header.load(path)) begin
    foreach (header.problems[i]) tb_error($sformatf("%s: %s", path, header.problems[i]));
    return;
  end
  build_reg_map();
  if (tb_errors != 0) return;
  foreach (reg_map[i]) decode_value.push_back(reg_map[i].reset);

  // Malformed drops give MALFORMED_DROPS a count that a stray write would clear
  for (int i = 0; i < malformed; i++) push_raw(0, i % NUM_PORTS, 0, 32'd1, 0);
  wait_drained(20000);
  foreach (reg_map[i])
    if (reg_map[i].name == "MALFORMED_DROPS") decode_value[i] = 32'(model.n_malformed);
  if (model.n_malformed != malformed)
    tb_error($sformatf("model counted %0d of %0d malformed drops", model.n_malformed, malformed));

  bus_align();
  for (int n = 0; n < transfers; n++) begin
    bus_op_t op;
    int      target;
    int      gap = $urandom % 8;
    bit      mapped = ($urandom % 16) != 0;

    // Gaps of 0 run back to back. A fifth of the transfers repeat the last
    // register, so reads often follow writes of the same word at once.
    if (gap > 5) gap = 0;
    if (n != 0 && gap != 0) bus_idle(gap, 1);
    target = ($urandom % 5 == 0) ? previous : $urandom % reg_map.size();
    op.write = 1'($urandom);
    op.prot = 3'($urandom);
    op.strobe = 4'($urandom);
    if (mapped) begin
      op.addr  = reg_map[target].addr | 16'($urandom % 4);
      op.wdata = decode_data(reg_map[target]);
      if (!op.write) op.wdata = $urandom;
    end else begin
      do op.addr = 16'($urandom); while (reg_at.exists(op.addr / 4));
      op.wdata = $urandom;
    end
    bus_transfer(op, rdata, err);
    if (mapped) begin
      decode_check(reg_map[target], target, op, rdata, err, mismatches);
      previous = target;
    end else begin
      unmapped++;
      if (!err || (!op.write && rdata !== 32'h0)) begin
        mismatches++;
        tb_error($sformatf(
                 "%s unmapped %h: PSLVERR %0b, data %h",
                 op.write ? "write to" : "read of",
                 op.addr,
                 err,
                 rdata
                 ));
      end
    end
  end
  bus_idle(4, 0);
  u_apb.psel    = 1'b0;
  u_apb.penable = 1'b0;
  $display("apb_decode: %0d transfers, %0d back to back, %0d after noise, %0d unmapped",
           bus_transfers, bus_back_to_back, bus_after_noise, unmapped);
  $display("apb_decode: %0d noise cycles on mapped addresses, %0d mismatches", bus_noise_mapped,
           mismatches);
  if (bus_back_to_back < transfers / 8 || bus_after_noise < transfers / 4)
    tb_error("too few back-to-back transfers or transfers after noise");

  // A quiet pass over the whole map, then the reset values back for traffic
  decode_full_check("after the noise");
  foreach (reg_map[i]) begin
    if (reg_map[i].access != ACCESS_RW) continue;
    reg_write(reg_map[i], reg_map[i].reset);
    decode_value[i] = reg_map[i].reset;
  end

  // Random quanta may have been applied during the noise
  u_apb.write(16'(header_value("RP_TM_APPLY")), 32'hFFFF_FFFF);
  decode_full_check("with the reset values written back");
  for (int i = 0; i < 20; i++)
    push_raw(rand_range(1, 2000), i % NUM_PORTS, 0, 32'd1 << ((i * 7) % NUM_PORTS),
             i % QUEUES_PER_PORT);
  wait_drained(50000);
  expect_idle_buffer("apb_decode");
endtask

// ============================================================================
// Credit overflow against a read or clearing write of its flag
// ============================================================================
// One extra credit pulse on an idle port, which holds every credit, is an
// overflow. It is placed at an offset from the access cycle of a read or of a
// clearing write. The latency from credit_return to the flag is not given, so
// the test checks the rule at the ports: a read shows the overflow exactly
// when the flag was set before the access cycle, and a clearing write leaves
// it set exactly when it was set in or after that cycle. At every offset the
// write must therefore leave the flag set exactly when the read did not see it.
localparam int MEET_LEAD = 14;
localparam int MEET_FIRST = -12;
localparam int MEET_LAST = 3;

logic [NUM_PORTS-1:0] meet_pulse;

task automatic meet_transfer(bit write, logic [31:0] wdata, int offset, logic [NUM_PORTS-1:0] ports,
                             output logic [31:0] rdata);
  int access = MEET_LEAD + 1;
  logic ready, err;
  logic [31:0] data;
  meet_pulse = '0;
  bus_align();
  force credit_return = meet_pulse;
  for (int n = 0; n <= MEET_LEAD + 5; n++) begin
    meet_pulse    = (n == access + offset) ? ports : '0;
    u_apb.psel    = n >= MEET_LEAD && n <= MEET_LEAD + 2;
    u_apb.penable = n == MEET_LEAD + 1 || n == MEET_LEAD + 2;
    u_apb.pwrite  = write;
    u_apb.paddr   = GAP_CREDIT_OVERFLOW;
    u_apb.pwdata  = wdata;
    u_apb.pstrb   = write ? 4'hf : 4'h0;
    u_apb.pprot   = 3'h0;
    bus_cycle(ready, data, err);
    if (n == MEET_LEAD + 1 && ready) tb_error("CREDIT_OVERFLOW access without its wait state");
    if (n == MEET_LEAD + 2) begin
      if (!ready || err)
        tb_error($sformatf("CREDIT_OVERFLOW access: PREADY %0b, PSLVERR %0b", ready, err));
      rdata = data;
    end
  end
  meet_pulse = '0;
  release credit_return;
endtask

task automatic meet_clear_all();
  u_apb.write(GAP_CREDIT_OVERFLOW, 32'hFFFF_FFFF);
  u_apb.expect_read(GAP_CREDIT_OVERFLOW, 32'h0);
endtask

// Strobed bytes of a W1C write clear only their own flags
task automatic meet_strobes();
  logic [NUM_PORTS-1:0] all = '1;
  logic [         31:0] rdata;
  logic [         31:0] expected;
  bit                   err;
  bit                   timeout;
  for (int strobe = 0; strobe < 16; strobe++) begin
    meet_transfer(1'b0, 32'h0, -MEET_LEAD, all, rdata);
    wait_cycles(16);
    u_apb.expect_read(GAP_CREDIT_OVERFLOW, 32'(all));
    u_apb.access_strobed(1'b1, GAP_CREDIT_OVERFLOW, 32'hFFFF_FFFF, 4'(strobe), rdata, err, timeout);
    if (err || timeout) tb_error($sformatf("strobed write %4b to CREDIT_OVERFLOW failed", strobe));
    expected = 32'(all) & ~strobe_bytes(4'(strobe));
    u_apb.expect_read(GAP_CREDIT_OVERFLOW, expected);
    meet_clear_all();
  end
endtask

task automatic test_credit_meet(int rounds);
  int          seen_before               [MEET_LAST-MEET_FIRST+1];
  int          kept                      [MEET_LAST-MEET_FIRST+1];
  int          trials = 0;
  int          threshold = MEET_LAST + 1;
  logic [31:0] rdata;
  logic [31:0] value;

  watchdog_limit = cycle + 400000;
  wait_cycles(50);
  meet_clear_all();

  for (int round = 0; round < rounds; round++) begin
    for (int offset = MEET_FIRST; offset <= MEET_LAST; offset++) begin
      int                   k = offset - MEET_FIRST;
      int                   port = (offset - MEET_FIRST + 5 * round) % NUM_PORTS;
      logic [NUM_PORTS-1:0] one = NUM_PORTS'(1) << port;
      bit                   read_set;
      bit                   write_kept;

      // Read: the pulse sets the flag whether or not the read saw it
      meet_transfer(1'b0, $urandom, offset, one, rdata);
      read_set = rdata[port];
      if ((rdata & ~(32'd1 << port)) != 0)
        tb_error($sformatf("credit_meet: read at offset %0d gave %h", offset, rdata));
      wait_cycles(16);
      u_apb.expect_read(GAP_CREDIT_OVERFLOW, 32'(one));
      meet_clear_all();

      // Clearing write of the port's own flag
      meet_transfer(1'b1, 32'(one), offset, one, rdata);
      wait_cycles(16);
      u_apb.read(GAP_CREDIT_OVERFLOW, value);
      write_kept = value[port];
      if ((value & ~(32'd1 << port)) != 0)
        tb_error($sformatf(
                 "credit_meet: after a write at offset %0d the flags read %h", offset, value));
      meet_clear_all();

      // A write that clears every other flag leaves this one set
      meet_transfer(1'b1, ~32'(one), offset, one, rdata);
      wait_cycles(16);
      u_apb.expect_read(GAP_CREDIT_OVERFLOW, 32'(one));
      meet_clear_all();

      if (read_set == write_kept)
        tb_error($sformatf(
                 "credit_meet: port %0d offset %0d: the read %0s the overflow and the write %0s it",
                 port,
                 offset,
                 read_set ? "saw" : "missed",
                 write_kept ? "kept" : "cleared"
                 ));
      seen_before[k] += read_set;
      kept[k] += write_kept;
      trials++;
    end
  end

  // The read sees pulses far enough ahead of its access and none after it
  for (int offset = MEET_FIRST; offset <= MEET_LAST; offset++) begin
    int k = offset - MEET_FIRST;
    $display("credit_meet: offset %0d, read saw %0d of %0d, write kept %0d of %0d", offset,
             seen_before[k], rounds, kept[k], rounds);
    if (seen_before[k] != 0 && seen_before[k] != rounds)
      tb_error($sformatf("credit_meet: offset %0d seen in only some rounds", offset));
    if (seen_before[k] == 0 && threshold > MEET_LAST) threshold = offset;
    if (seen_before[k] != 0 && threshold <= MEET_LAST)
      tb_error($sformatf("credit_meet: offset %0d seen after an earlier offset was not", offset));
    if (offset >= 0 && kept[k] != rounds)
      tb_error($sformatf(
               "credit_meet: a clearing write erased an overflow %0d cycles after it", offset));
  end
  if (seen_before[0] != rounds)
    tb_error($sformatf("credit_meet: no read saw a pulse %0d cycles ahead", -MEET_FIRST));
  $display("credit_meet: %0d trials, pulses from offset %0d on met the write", trials, threshold);

  meet_strobes();

  // Traffic after the pulses still flows on every port
  for (int p = 0; p < NUM_PORTS; p++) push_raw(64, (p + 1) % NUM_PORTS, 0, 32'd1 << p, 0);
  wait_drained(20000);
  u_apb.expect_read(GAP_CREDIT_OVERFLOW, 32'h0);
  expect_idle_buffer("credit_meet");
endtask

// ============================================================================
// Storm timing at small watchdog settings
// ============================================================================
// Detection times of a few ticks are short against two scan periods, so the
// storm window of the interface is wide here and its lower end is loose. Each
// storm is also held to the visit rules of the interface. The scan visits
// every queue once per P cycles from the cycle the pause rises, so the stamp
// is taken at a visit from t to t + P, one cycle of slack included for the
// switch to the fast scan. The storm comes at a later visit of the queue,
// k scan periods on, where k is the fewest periods that span (D - 1) * T + 1
// cycles at the earliest and D * T at the latest, and shows two cycles after
// that visit.
function automatic void check_storm_visits(string what, longint latency, int detect, int timebase);
  longint period = NUM_QUEUES;
  longint fewest = (longint'(detect - 1) * timebase + 1 + period - 1) / period;
  longint most = (longint'(detect) * timebase + period - 1) / period;
  longint lo = fewest * period + 2;
  longint hi = period + most * period + 2;
  $display("%s: storm %0d cycles after the pause, visit bounds %0d to %0d", what, latency, lo, hi);
  if (latency < lo || latency > hi)
    tb_error($sformatf(
             "%s: storm %0d cycles after the pause, outside the visit bounds %0d to %0d",
             what,
             latency,
             lo,
             hi
             ));
endfunction

task automatic test_storm_small();
  int          configs[5][3] = '{'{30, 20, 1}, '{12, 10, 2}, '{5, 5, 4}, '{2, 2, 1}, '{1, 1, 3}};
  logic [31:0] value;

  watchdog_limit = cycle + 3000000;
  start_pfc_monitor();
  set_mac_line_rates(1);
  for (int c = 0; c < 5; c++) begin
    int detect = configs[c][0];
    int restore = configs[c][1];
    int timebase = configs[c][2];
    set_watchdog(detect, restore, timebase);
    for (int k = 0; k < 3; k++) begin
      int port = (5 * c + 3 * k + 1) % NUM_PORTS;
      int prio = (k == 1) ? LOSSLESS_PRIO_B : LOSSLESS_PRIO_A;
      int queue = queue_of_prio(prio, k / 2);
      int gq = port * QUEUES_PER_PORT + queue;
      int phase = $urandom % (16 * NUM_QUEUES);
      int storms = storm_events[gq];
      string what = $sformatf(
          "storm_small T=%0d D=%0d R=%0d port %0d queue %0d phase %0d",
          timebase,
          detect,
          restore,
          port,
          queue,
          phase
      );
      storm_trial(what, port, queue, phase, detect, restore, timebase);
      if (storm_events[gq] != storms)
        check_storm_visits(what, storm_cycle[gq] - pause_rise[port*8+prio], detect, timebase);
      expect_storm_counts(gq);
    end
  end
  u_apb.read(REG_LOSSLESS_DROPS, value);
  if (value != 0) tb_error($sformatf("LOSSLESS_DROPS %0d after drop-mode drops", value));
  expect_idle_buffer("storm_small");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gap_tests(input string name, output bit found);
  found = 1;
  case (name)
    "apb_decode":  test_apb_decode(4000);
    "credit_meet": test_credit_meet(2);
    "storm_small": test_storm_small();
    default:       found = 0;
  endcase
endtask
