// =============================================================================
// tb_match_harness.svh : shared harness of the match-table testbenches
// =============================================================================

// Included in the module body of tb_em and tb_tcm. The includer declares
// LATENCY, ECC_WINDOW, SCRUB_GAP, ECC_PORTS, CODE_W and NUM_WORDS (the
// SECDED words of the table), and the functions model_clear, model_lookup,
// apply_maint, store_word, word_data, expect_word_event, injection_ready,
// flip_word and check_state.

// =============================================================================
// Requests and expectations
// =============================================================================
typedef enum int {
  REQ_IDLE,
  REQ_LOOKUP,
  REQ_MAINT
} req_kind_e;

typedef struct {
  req_kind_e        kind;
  logic [KEY_W-1:0] key;
  maint_t           maint;
} req_t;

typedef struct {
  bit                    check;
  bit                    lookup;
  bit                    hit;
  logic [ACT_NUM_W-1:0]  action;
  logic [ACT_DATA_W-1:0] data;
  maint_t                maint;
  logic [KEY_W-1:0]      key;
} expect_t;

typedef struct {
  int unsigned cycle;
  ecc_event_t  event_value;
} ecc_expect_t;

string       mode_name;
mi_tb_random rng;
int unsigned cycle;
int unsigned max_cycle;
int unsigned errors;
int unsigned lookups_checked;
int unsigned hits_checked;
int unsigned maint_checked;
int unsigned ecc_checked;
int unsigned injections;
int unsigned resets;
int unsigned sweep_words;
int unsigned last_scrub;
int unsigned last_busy;

// =============================================================================
// Clock and DUT signals
// =============================================================================
logic        clk;
logic        rst_n;

initial begin
  clk = 1'b0;
  forever #5 clk = ~clk;
end

logic                         lookup;
logic        [     KEY_W-1:0] key;
logic                         maint_valid;
maint_t                       maint_in;
logic                         hit;
logic        [ ACT_NUM_W-1:0] action;
logic        [ACT_DATA_W-1:0] data;
maint_t                       maint_out;
logic                         sweep_active;
logic        [          13:0] sweep_addr;
ecc_event_t  [ ECC_PORTS-1:0] ecc;

expect_t                      expect_q     [        $];
ecc_expect_t                  ecc_q        [ECC_PORTS] [$];
int                           inject_q     [        $];
logic        [    CODE_W-1:0] inject_mask_q[        $];
req_t                         req_q        [        $];
logic        [    CODE_W-1:0] flip_mask    [NUM_WORDS];

// =============================================================================
// Checks
// =============================================================================
task automatic check_outputs();
  expect_t want;
  want = expect_q.pop_front();
  if (!want.check) begin
    return;
  end
  if (want.lookup) begin
    lookups_checked++;
    if (hit !== want.hit) begin
      $display("ERROR cycle %0d: key %h hit %b, expected %b", cycle, want.key, hit, want.hit);
      errors++;
    end else if (want.hit) begin
      hits_checked++;
      if (action !== want.action || data !== want.data) begin
        $display("ERROR cycle %0d: key %h action %h data %h, expected %h %h", cycle, want.key,
                 action, data, want.action, want.data);
        errors++;
      end
    end
  end else if (hit !== 1'b0) begin
    $display("ERROR cycle %0d: hit without a lookup", cycle);
    errors++;
  end
  if (maint_out !== want.maint) begin
    $display("ERROR cycle %0d: maintenance result table %0d op %0d index %h done %b flags %b%b",
             cycle, maint_out.table_id, maint_out.op, maint_out.index, maint_out.done,
             maint_out.ecc_single, maint_out.ecc_double);
    $display("ERROR   expected table %0d op %0d index %h done %b flags %b%b; data %0s",
             want.maint.table_id, want.maint.op, want.maint.index, want.maint.done,
             want.maint.ecc_single, want.maint.ecc_double,
             (maint_out.data === want.maint.data) ? "equal" : "differs");
    errors++;
  end else if (want.maint.done) begin
    maint_checked++;
  end
endtask

// Each event port in order, within ECC_WINDOW cycles of the request
task automatic check_ecc();
  ecc_expect_t want;
  for (int p = 0; p < ECC_PORTS; p++) begin
    if (ecc[p].corrected || ecc[p].uncorrected) begin
      if (ecc_q[p].size() == 0) begin
        $display("ERROR cycle %0d: port %0d unexpected ECC event addr %h", cycle, p, ecc[p].addr);
        errors++;
      end else begin
        want = ecc_q[p].pop_front();
        if (ecc[p] !== want.event_value || cycle <= want.cycle) begin
          $display(
              "ERROR cycle %0d: port %0d ECC event %b%b addr %h syndrome %h, expected %b%b %h %h",
              cycle, p, ecc[p].corrected, ecc[p].uncorrected, ecc[p].addr, ecc[p].syndrome,
              want.event_value.corrected, want.event_value.uncorrected, want.event_value.addr,
              want.event_value.syndrome);
          errors++;
        end else begin
          ecc_checked++;
        end
      end
    end
    if (ecc_q[p].size() != 0 && cycle > ecc_q[p][0].cycle + ECC_WINDOW) begin
      $display("ERROR cycle %0d: port %0d ECC event of cycle %0d missing", cycle, p,
               ecc_q[p][0].cycle);
      void'(ecc_q[p].pop_front());
      errors++;
    end
  end
endtask

function automatic bit output_active();
  bit active;
  active = (hit !== 1'b0);
  for (int p = 0; p < ECC_PORTS; p++) begin
    active |= ecc[p].corrected || ecc[p].uncorrected;
  end
  return active;
endfunction

// =============================================================================
// Model
// =============================================================================
function automatic int flips(input int index);
  return $countones(flip_mask[index]);
endfunction

// Model effect and expected result of a request, in issue order
function automatic expect_t model_apply(input req_t req);
  expect_t want;
  want       = '{default: '0};
  want.check = 1'b1;
  want.maint = req.maint;
  if (req.kind == REQ_LOOKUP) begin
    want       = model_lookup(req.key);
    want.maint = req.maint;
  end else if (req.kind == REQ_MAINT) begin
    want.maint.done = 1'b1;
    apply_maint(req.maint, want);
  end
  return want;
endfunction

// A slot on one SECDED word: a write clears its flips, a read returns it
// as the decoder gives it, and a scrub rewrites a corrected word
function automatic void apply_word_slot(input int index, input maint_t maint, inout expect_t want);
  if (maint.op == MOP_WRITE) begin
    want.maint.ecc_single = 1'b0;
    want.maint.ecc_double = 1'b0;
    store_word(index, maint.data);
    flip_mask[index] = '0;
    return;
  end
  want.maint.ecc_single = (flips(index) == 1);
  want.maint.ecc_double = (flips(index) == 2);
  if (maint.op == MOP_READ) begin
    want.maint.data = word_data(index);
  end
  expect_word_event(index);
  if (maint.op != MOP_READ && flips(index) == 1) begin
    flip_mask[index] = '0;
  end
endfunction

task automatic apply_injections();
  while (inject_q.size() != 0 && injection_ready()) begin
    int                index;
    logic [CODE_W-1:0] mask;
    index = inject_q.pop_front();
    mask  = inject_mask_q.pop_front();
    if (flip_mask[index] == '0) begin
      flip_word(index, mask);
      flip_mask[index] = mask;
      injections++;
    end
  end
endtask

// =============================================================================
// Cycle
// =============================================================================
function automatic maint_t junk_maint();
  return maint_t'(rng.bits($bits(maint_t)));
endfunction

task automatic step();
  req_t    req;
  expect_t want;
  @(negedge clk);
  cycle++;
  if (cycle > max_cycle) begin
    $display("ERROR: watchdog at cycle %0d", cycle);
    $finish;
  end
  check_outputs();
  check_ecc();
  apply_injections();

  req = idle_req();
  if (req_q.size() != 0) begin
    req = req_q.pop_front();
  end
  lookup      = (req.kind == REQ_LOOKUP);
  key         = req.key;
  maint_valid = (req.kind == REQ_MAINT);
  maint_in    = req.maint;
  if (req.kind != REQ_IDLE) begin
    last_busy = cycle;
  end
  if (req.kind == REQ_MAINT && req.maint.op == MOP_SCRUB) begin
    last_scrub = cycle;
  end
  want = model_apply(req);
  expect_q.push_back(want);
endtask

task automatic drain();
  while (req_q.size() != 0) begin
    step();
  end
  repeat (LATENCY + ECC_WINDOW + 1) step();
endtask

// =============================================================================
// Requests
// =============================================================================
function automatic req_t idle_req();
  req_t req;
  req.kind  = REQ_IDLE;
  req.key   = KEY_W'(rng.bits(KEY_W));
  req.maint = junk_maint();
  return req;
endfunction

function automatic void push_lookup(input logic [KEY_W-1:0] probe);
  req_t req;
  req      = idle_req();
  req.kind = REQ_LOOKUP;
  req.key  = probe;
  req_q.push_back(req);
endfunction

function automatic void push_idle(input int count);
  repeat (count) req_q.push_back(idle_req());
endfunction

// One flipped bit, or two distinct bits in 40% of the draws
function automatic logic [CODE_W-1:0] random_flips();
  int                first;
  int                second;
  logic [CODE_W-1:0] mask;
  first  = int'(rng.below(CODE_W));
  second = int'(rng.below(CODE_W - 1));
  if (second >= first) begin
    second++;
  end
  mask = CODE_W'(1) << first;
  if (rng.chance(40)) begin
    mask |= CODE_W'(1) << second;
  end
  return mask;
endfunction

// =============================================================================
// Reset and sweep
// =============================================================================
// Results of slots in flight are lost, nothing appears from the first edge
// with reset low on, and the sweep starts in the first cycle after reset
task automatic reset_dut(input int unsigned cycles);
  expect_t idle_expect;
  @(negedge clk);
  cycle++;
  rst_n        = 1'b0;
  lookup       = 1'b0;
  maint_valid  = 1'b0;
  maint_in     = junk_maint();
  sweep_active = 1'b0;
  sweep_addr   = '0;
  req_q.delete();
  inject_q.delete();
  inject_mask_q.delete();
  expect_q.delete();
  for (int p = 0; p < ECC_PORTS; p++) begin
    ecc_q[p].delete();
  end
  repeat (cycles) begin
    @(negedge clk);
    cycle++;
    if (output_active()) begin
      $display("ERROR cycle %0d: output activity in reset", cycle);
      errors++;
    end
  end
  rst_n = 1'b1;
  resets++;

  sweep_active = 1'b1;
  for (int unsigned a = 0; a < sweep_words; a++) begin
    sweep_addr = 14'(a);
    @(negedge clk);
    cycle++;
    if (output_active()) begin
      $display("ERROR cycle %0d: output activity during the reset sweep", cycle);
      errors++;
    end
  end
  sweep_active = 1'b0;
  sweep_addr   = '0;
  model_clear();
  check_state();

  // The cycles after the sweep carry no result
  idle_expect       = '{default: '0};
  idle_expect.check = 1'b1;
  idle_expect.maint = maint_in;
  repeat (LATENCY) expect_q.push_back(idle_expect);
  last_scrub = 0;
  last_busy  = cycle;
endtask

// =============================================================================
// Start and verdict
// =============================================================================
task automatic start_run(input string default_mode, input int unsigned default_cycles);
  rst_n        = 1'b0;
  lookup       = 1'b0;
  key          = '0;
  maint_valid  = 1'b0;
  maint_in     = '0;
  sweep_active = 1'b0;
  sweep_addr   = '0;
  errors       = 0;
  cycle        = 0;
  last_scrub   = 0;
  last_busy    = 0;
  rng          = new(run_seed());
  max_cycle    = max_cycles(default_cycles);
  if (!$value$plusargs("sweep_words=%d", sweep_words)) begin
    sweep_words = SWEEP_WORDS;
  end
  if (!$value$plusargs("mode=%s", mode_name)) begin
    mode_name = default_mode;
  end
endtask

task automatic unknown_mode();
  $display("ERROR: unknown mode %s", mode_name);
  $finish;
endtask

task automatic finish_run();
  if (errors == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("ERROR: %0d errors", errors);
  end
  $finish;
endtask
