// =============================================================================
// blr_pmu_agent.svh : PMU agent, handshake monitor and power-state reference
// =============================================================================

// =============================================================================
// RAM wrappers seen by blr_ram_power_probe
// =============================================================================
localparam int unsigned RAM_TAG   = 0;
localparam int unsigned RAM_SF    = 1;
localparam int unsigned RAM_DATA  = 2;
localparam int unsigned RAM_OTHER = 3;
localparam int unsigned RAM_MAX   = 512;

typedef struct {
  int unsigned row;
  int unsigned bit_index;
} ram_flip_t;

int unsigned       ram_count;
int unsigned       ram_slice[RAM_MAX];
int unsigned       ram_kind[RAM_MAX];
int unsigned       ram_depth[RAM_MAX];
int unsigned       ram_width[RAM_MAX];
string             ram_path[RAM_MAX];
longint unsigned   ram_access[RAM_MAX];
longint unsigned   ram_gated_cycles[RAM_MAX];
bit                ram_gated[RAM_MAX];
bit                ram_sleep[RAM_MAX];
ram_flip_t         ram_flips[RAM_MAX][$];
longint unsigned   ram_flips_done;

function automatic int ram_register(int unsigned slice, int unsigned kind, int unsigned depth,
                                    int unsigned width, string path);
  if (ram_count >= RAM_MAX) return -1;
  ram_slice[ram_count] = slice;
  ram_kind[ram_count]  = kind;
  ram_depth[ram_count] = depth;
  ram_width[ram_count] = width;
  ram_path[ram_count]  = path;
  return ram_count++;
endfunction

function automatic void ram_list(int unsigned slice, int unsigned kind, ref int unsigned ids[$]);
  ids.delete();
  for (int i = 0; i < ram_count; i++)
    if (ram_slice[i] == slice && ram_kind[i] == kind) ids.push_back(i);
endfunction

// Applied by the probe at its next rising edge
function automatic void ram_flip(int unsigned id, int unsigned row, int unsigned bit_index);
  ram_flips[id].push_back('{row: row, bit_index: bit_index});
endfunction

// The probe takes its flips through this function, because a pop_front
// written in the bound module on the package's array of queues never
// emptied the queue in Verilator 5.052.
function automatic bit ram_flip_next(int unsigned id, output ram_flip_t f);
  if (ram_flips[id].size() == 0) return 0;
  f = ram_flips[id].pop_front();
  return 1;
endfunction

// =============================================================================
// Data bank clock enables seen by blr_bank_power_probe
// =============================================================================
bit                      bank_probe_found[4];
longint unsigned         bank_cycles[4];
longint unsigned         bank_en_cycles[4][BANKS];
logic [WAY_GROUPS-1:0]   group_gate_now[4];

function automatic void bank_counts_clear(int unsigned slice);
  bank_cycles[slice] = 0;
  for (int b = 0; b < BANKS; b++) bank_en_cycles[slice][b] = 0;
endfunction

// =============================================================================
// PMU agent
// =============================================================================
typedef class blr_env;

typedef enum int {
  PMU_ACCEPT,
  PMU_DENY,
  PMU_FREE
} pmu_pred_e;

// Either side of a condition, or not determined by the testbench
typedef enum int {
  COND_NO,
  COND_YES,
  COND_UNKNOWN
} cond_e;

class blr_pmu_agent;

  virtual blr_slice_if vif;
  int unsigned         slice;
  blr_env              env;

  // Reference of the power state, moved by every accept the monitor sees
  pwr_state_e          state = PWR_ON;
  pwr_state_e          before_retention = PWR_ON;
  pwr_state_e          requested = PWR_ON;
  pwr_state_e          requested_from = PWR_ON;
  longint              entered;
  longint              quiet_cycles;

  // Monitor state
  bit                  monitor_started;
  bit                  answer_seen;
  longint              req_dropped = -1;
  longint              last_flit = -1000000;
  longint              flit_in_low_power = -1;
  longint              flit_waiting = -1;
  longint              left_low_power = -1000000;
  int unsigned         active_lag = 4;
  int unsigned         drop_limit = 1000;

  // Statistics
  longint              accepts;
  longint              denies;
  longint              checked;
  longint              active_rises;
  longint              transitions[4][4];

  function new(virtual blr_slice_if vif, int unsigned slice);
    this.vif   = vif;
    this.slice = slice;
  endfunction

  function void idle();
    vif.pmu_req   = 1'b0;
    vif.pmu_state = PWR_ON;
  endfunction

  function bit low_power();
    return state inside {PWR_RETENTION, PWR_OFF};
  endfunction

  // ===========================================================================
  // Power-state table
  // ===========================================================================
  function pmu_pred_e predict(pwr_state_e to, cond_e busy, cond_e maint);
    if (to == state) return PMU_ACCEPT;
    case (state)
      PWR_ON, PWR_WAYS_REDUCED: begin
        if (to == PWR_ON) return PMU_ACCEPT;
        if (to == PWR_WAYS_REDUCED) begin
          if (state != PWR_ON) return PMU_DENY;
          return maint == COND_YES ? PMU_DENY : maint == COND_NO ? PMU_ACCEPT : PMU_FREE;
        end
        if (busy == COND_YES || maint == COND_YES) return PMU_DENY;
        if (busy == COND_NO && maint == COND_NO) return PMU_ACCEPT;
        return PMU_FREE;
      end
      PWR_RETENTION: return to == before_retention ? PMU_ACCEPT : PMU_DENY;
      default:       return to == PWR_ON ? PMU_ACCEPT : PMU_DENY;
    endcase
  endfunction

  // ===========================================================================
  // Handshake
  // ===========================================================================
  // Returns 1 when accepted, 0 when denied
  task automatic request(pwr_state_e to, output bit accepted, input int unsigned limit = 100000);
    request_checked(to, PMU_FREE, accepted, limit);
  endtask

  // The slice is taken as busy when a memory transfer stays pending through
  // the whole request, and as idle when the testbench saw no traffic for
  // quiet cycles before it and none during it.
  task automatic request_judged(pwr_state_e to, output bit accepted, input cond_e maint = COND_NO,
                                input int unsigned quiet = 200, input int unsigned limit = 100000);
    cond_e     busy;
    pmu_pred_e pred;
    bit        was_quiet;
    bit        stayed_busy;
    bit        stayed_idle;
    bit        done = 0;
    was_quiet = env != null && quiet_for(quiet);
    stayed_busy = env != null && env.mem[slice].busy();
    stayed_idle = was_quiet;
    fork
      begin
        request_checked(to, PMU_FREE, accepted, limit, 0);
        done = 1;
      end
      begin
        while (!done && (vif.pmu_req !== 1'b1 || (vif.pmu_accept !== 1'b1 && vif.pmu_deny !== 1'b1))) begin
          @(posedge vif.clk_i);
          #7;
          if (env != null) begin
            if (!env.mem[slice].busy()) stayed_busy = 0;
            if (env.busy()) stayed_idle = 0;
          end
        end
      end
    join
    busy = stayed_busy ? COND_YES : stayed_idle ? COND_NO : COND_UNKNOWN;
    pred = predict_from(requested_from, to, busy, maint);
    judge(to, pred, accepted);
  endtask

  function bit quiet_for(int unsigned n);
    return quiet_cycles >= n;
  endfunction

  function pmu_pred_e predict_from(pwr_state_e from, pwr_state_e to, cond_e busy, cond_e maint);
    pwr_state_e keep = state;
    pmu_pred_e  p;
    state = from;
    p = predict(to, busy, maint);
    state = keep;
    return p;
  endfunction

  function void judge(pwr_state_e to, pmu_pred_e pred, bit accepted);
    string seen = "denied";
    string want = "deny";
    if (pred == PMU_FREE) return;
    checked++;
    if (accepted) seen = "accepted";
    if (pred == PMU_ACCEPT) want = "accept";
    if (accepted != (pred == PMU_ACCEPT))
      tb_error($sformatf("pmu %0d: %s to %s %s, the power-state table gives %s", slice,
                         requested_from.name(), to.name(), seen, want));
  endfunction

  task automatic request_checked(pwr_state_e to, pmu_pred_e want, output bit accepted,
                                 input int unsigned limit = 100000, input bit check_now = 1);
    int unsigned n = 0;
    @(posedge vif.clk_i);
    #2;
    vif.pmu_state = to;
    @(posedge vif.clk_i);
    #2;
    requested_from = state;
    requested      = to;
    vif.pmu_req    = 1'b1;
    forever begin
      #6;
      if (vif.pmu_accept === 1'b1 || vif.pmu_deny === 1'b1) break;
      if (++n > limit) begin
        tb_error($sformatf("pmu %0d: no answer to %s in %0d cycles", slice, to.name(), limit));
        accepted = 0;
        vif.pmu_req = 1'b0;
        return;
      end
      @(posedge vif.clk_i);
      #2;
    end
    accepted = vif.pmu_accept;
    if (check_now) judge(to, want, accepted);
    @(posedge vif.clk_i);
    #2;
    vif.pmu_req = 1'b0;
    n = 0;
    forever begin
      #6;
      if (vif.pmu_accept !== 1'b1 && vif.pmu_deny !== 1'b1) break;
      if (++n > drop_limit) break;
      @(posedge vif.clk_i);
      #2;
    end
  endtask

  // Wake as the PMU would when pmu_active_o asks for it
  task automatic wake(output bit accepted);
    pwr_state_e to = state == PWR_RETENTION ? before_retention : PWR_ON;
    request_checked(to, PMU_ACCEPT, accepted);
  endtask

  // ===========================================================================
  // Random legal sequences of the four states
  // ===========================================================================
  task automatic random_walk(int unsigned steps, int unsigned dwell_max = 1500,
                             int unsigned gap_max = 400);
    for (int unsigned i = 0; i < steps; i++) begin
      pwr_state_e to = pwr_state_e'(urand(0, 3));
      bit         ok;
      request_judged(to, ok);
      if (ok && low_power()) begin
        int unsigned dwell = urand(20, dwell_max);
        longint      t0    = tb_cycle;
        while (tb_cycle - t0 < dwell && vif.pmu_active !== 1'b1) @(posedge vif.clk_i);
        if (vif.pmu_active === 1'b1) repeat (urand(1, 40)) @(posedge vif.clk_i);
        if (chance(200)) begin
          request_judged(pwr_state_e'(urand(0, 3)), ok);
          if (ok && !low_power()) continue;
        end
        if (low_power()) wake(ok);
      end
      repeat (urand(1, gap_max)) @(posedge vif.clk_i);
    end
  endtask

  // ===========================================================================
  // Cycle-by-cycle checks of section 10.1
  // ===========================================================================
  task automatic monitor();
    logic prev_req    = 1'b0;
    logic prev_accept = 1'b0;
    logic prev_deny   = 1'b0;
    logic prev_active = 1'b0;
    pwr_state_e prev_want = PWR_ON;
    if (monitor_started) return;
    monitor_started = 1;
    forever begin
      @(posedge vif.clk_i);
      #8;
      if (vif.rst_ni !== 1'b1) begin
        if (vif.pmu_accept !== 1'b0 || vif.pmu_deny !== 1'b0 || vif.pmu_active !== 1'b0)
          tb_error($sformatf("pmu %0d: accept, deny or active not low in reset", slice));
        state             = PWR_ON;
        before_retention  = PWR_ON;
        answer_seen       = 0;
        flit_in_low_power = -1;
        flit_waiting      = -1;
        req_dropped       = -1;
        quiet_cycles      = 0;
        prev_req          = 1'b0;
        prev_accept       = 1'b0;
        prev_deny         = 1'b0;
        prev_active       = 1'b0;
        continue;
      end
      if (env != null) quiet_cycles = env.busy() ? 0 : quiet_cycles + 1;

      // Answers
      if (vif.pmu_accept === 1'b1 && vif.pmu_deny === 1'b1)
        tb_error($sformatf("pmu %0d: accept and deny together", slice));
      if (!prev_accept && vif.pmu_accept === 1'b1 && vif.pmu_req !== 1'b1)
        tb_error($sformatf("pmu %0d: accept raised without a request", slice));
      if (!prev_deny && vif.pmu_deny === 1'b1 && vif.pmu_req !== 1'b1)
        tb_error($sformatf("pmu %0d: deny raised without a request", slice));
      if (prev_req && vif.pmu_req === 1'b1 && prev_accept && vif.pmu_accept !== 1'b1)
        tb_error($sformatf("pmu %0d: accept dropped while the request is high", slice));
      if (prev_req && vif.pmu_req === 1'b1 && prev_deny && vif.pmu_deny !== 1'b1)
        tb_error($sformatf("pmu %0d: deny dropped while the request is high", slice));
      if (answer_seen && vif.pmu_req === 1'b1
          && ((!prev_accept && vif.pmu_accept === 1'b1) || (!prev_deny && vif.pmu_deny === 1'b1)))
        tb_error($sformatf("pmu %0d: a second answer to one request", slice));
      if (prev_req && vif.pmu_req === 1'b1 && vif.pmu_state !== prev_want)
        tb_error($sformatf("pmu %0d: PMU changed the state while requesting", slice));
      if (vif.pmu_req === 1'b1 && !prev_req && (prev_accept || prev_deny))
        tb_error($sformatf("pmu %0d: PMU raised a request before the answer dropped", slice));

      // Accept moves the reference state
      if (vif.pmu_accept === 1'b1 && !prev_accept) begin
        accepts++;
        transitions[state][vif.pmu_state]++;
        if (vif.pmu_state == PWR_RETENTION && state != PWR_RETENTION) before_retention = state;
        if (vif.pmu_state != state) begin
          if (low_power()) left_low_power = tb_cycle;
          state   = vif.pmu_state;
          entered = tb_cycle;
          flit_in_low_power = -1;
          flit_waiting      = -1;
        end
      end
      if (vif.pmu_deny === 1'b1 && !prev_deny) denies++;
      if ((vif.pmu_accept === 1'b1 || vif.pmu_deny === 1'b1) && vif.pmu_req === 1'b1) answer_seen = 1;

      // Answer drops after the request drops
      if (prev_req && vif.pmu_req !== 1'b1) req_dropped = tb_cycle;
      if (vif.pmu_req !== 1'b1 && (vif.pmu_accept === 1'b1 || vif.pmu_deny === 1'b1)) begin
        if (req_dropped >= 0 && tb_cycle - req_dropped > drop_limit) begin
          tb_error($sformatf("pmu %0d: answer still high %0d cycles after the request dropped",
                             slice, drop_limit));
          req_dropped = -1;
        end
      end
      if (vif.pmu_req !== 1'b1 && vif.pmu_accept !== 1'b1 && vif.pmu_deny !== 1'b1) answer_seen = 0;

      // pmu_active_o: only in RETENTION or OFF, and only while a flit waits
      // A flit from just before the entry may or may not have been taken, so
      // it allows pmu_active_o without requiring it.
      if (vif.req_valid === 1'b1 || vif.rspi_valid !== 2'b00 || vif.dati_valid === 1'b1) begin
        last_flit = tb_cycle;
        if (low_power() && flit_in_low_power < 0) flit_in_low_power = tb_cycle;
        if (low_power() && flit_waiting < 0) flit_waiting = tb_cycle;
      end
      if (low_power() && flit_in_low_power < 0 && last_flit >= entered - active_lag)
        flit_in_low_power = last_flit;
      if (vif.pmu_active === 1'b1 && !prev_active) active_rises++;
      if (vif.pmu_active === 1'b1 && !low_power() && tb_cycle - left_low_power > active_lag)
        tb_error($sformatf("pmu %0d: pmu_active_o high in %s", slice, state.name()));
      if (vif.pmu_active === 1'b1 && low_power() && flit_in_low_power < 0)
        tb_error($sformatf("pmu %0d: pmu_active_o high in %s with no inbound flit waiting", slice,
                           state.name()));
      if (vif.pmu_active !== 1'b1 && low_power() && flit_waiting >= 0
          && tb_cycle - flit_waiting > active_lag)
        tb_error($sformatf("pmu %0d: pmu_active_o low in %s while a flit waits since cycle %0d",
                           slice, state.name(), flit_waiting));

      prev_req    = vif.pmu_req;
      prev_accept = vif.pmu_accept;
      prev_deny   = vif.pmu_deny;
      prev_active = vif.pmu_active;
      prev_want   = vif.pmu_state;
    end
  endtask

  function void report();
    string s = "";
    for (int f = 0; f < 4; f++)
      for (int t = 0; t < 4; t++)
        if (transitions[f][t] != 0)
          s = {s, $sformatf(" %s>%s:%0d", pwr_state_e'(f), pwr_state_e'(t), transitions[f][t])};
    $display("pmu %0d: %0d accepted, %0d denied, %0d judged by the table, %0d pmu_active rises,%s",
             slice, accepts, denies, checked, active_rises, s);
  endfunction

endclass
