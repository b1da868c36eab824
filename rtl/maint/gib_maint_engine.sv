// gib_maint_engine: maintenance engine: one command at a time from the register block (or the
// quiesce clean of the power controller), split into operations on one gib_maint_if per bank.
//
// Function: DECODE turns the command into per-bank work (range lines by home bank, one set and
//   way operation, one sweep, way shutdown or power-up per bank), refuses a shutdown of the last
//   way on, and skips no-op commands; one gib_maint_bank_seq per bank issues and collects; done
//   pulses when every bank has finished, with the OR of the banks' error and write flags.
//   way_off[w] is set when a shutdown of w completes and cleared when a power-up leaves
//   DECODE; the power-up sweep waits until way_pwr_on[w] has been high PWRUP_SETTLE cycles.
//   Way lockdown: a shutdown of a locked way, or of the last way that is on and unlocked, is
//   refused (error and locked); the include-locked flag goes with every operation; done_locked
//   is the OR of the banks' locked flags (a locked line left, a fetched line not locked).
//   Clean and clean-invalidate (range, set and way, whole cache, quiesce clean): wb_drain
//   (register) drains the victims held by write-back batching while the command runs, and done
//   waits until every victim entry in use when the banks finished has had its write response.
// Latency: command taken in c -> DECODE c + 1 -> sequencers start c + 2 (power-up: after the
//   settle wait) -> done the cycle after every sequencer finished (a clean: and the victim
//   entries in use then were freed); a no-op command done in c + 2.
// Handshakes: cmd_valid/cmd_ready (cmd_ready low while held or busy or a quiesce clean asks);
//   gib_maint_if valid/ready per bank; four-phase q_clean_req/q_clean_done; done is a pulse.
module gib_maint_engine #(
    parameter  string         CONFIG       = "datacenter_nvme",
    parameter  gib_pkg::cfg_t CFG          = gib_pkg::cfg_by_name(CONFIG),
    parameter  int unsigned   STEPS        = 1,
    parameter  int unsigned   PWRUP_SETTLE = 2,
    localparam int unsigned   NB           = CFG.num_banks,
    localparam int unsigned   VBV_W        = NB * gib_pkg::MAX_VICTIMS
) (
    // Clock (free-running) and reset
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Banks
           gib_maint_if.engine                            maint_o      [NB],
    // Command from the register block (stable while cmd_valid is high)
    input  logic                                          cmd_valid,
    output logic                                          cmd_ready,
    input  gib_pkg::maint_op_e                            cmd_op,
    input  logic               [                     2:0] cmd_kind,
    input  logic               [gib_pkg::LINE_ADDR_W-1:0] cmd_first,
    input  logic               [gib_pkg::LINE_ADDR_W-1:0] cmd_last,
    input  logic               [ gib_pkg::BANK_IDX_W-1:0] cmd_bank,
    input  logic               [  gib_pkg::SET_IDX_W-1:0] cmd_set,
    input  logic               [  gib_pkg::WAY_IDX_W-1:0] cmd_way,
    input  logic                                          cmd_incl,
    // Lock mask (way lockdown, live)
    input  logic               [   gib_pkg::MAX_WAYS-1:0] lock_ways,
    // Completion to the register block
    output logic                                          done,
    output logic                                          done_error,
    output logic                                          done_write,
    output logic                                          done_locked,
    output logic                                          busy,
    // Power and quiesce controller
    input  logic                                          maint_hold,
    input  logic                                          q_clean_req,
    output logic                                          q_clean_done,
    output logic               [   gib_pkg::MAX_WAYS-1:0] way_off,
    input  logic               [   gib_pkg::MAX_WAYS-1:0] way_pwr_on,
    // Victim buffers (entries in use, bank b at b * MAX_VICTIMS) and the write-back batching drain
    input  logic               [               VBV_W-1:0] vb_valid = '0,
    output logic                                          wb_drain
);

  import gib_pkg::*;

  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("gib_maint_engine: illegal configuration");
  end
  if (NB < 2) begin : g_banks_check
    $error("gib_maint_engine: the range split needs at least two banks");
  end
  if ((STEPS < 1) || (STEPS > 8)) begin : g_steps_check
    $error("gib_maint_engine: STEPS must be 1 to 8");
  end
  if ((PWRUP_SETTLE < 1) || (PWRUP_SETTLE > 255)) begin : g_settle_check
    $error("gib_maint_engine: PWRUP_SETTLE must be 1 to 255");
  end

  localparam int unsigned SettleW = 8;

  typedef enum logic [2:0] {
    ST_IDLE     = 3'd0,
    ST_DECODE   = 3'd1,  // classify the command, prepare the banks' work
    ST_PWR_WAIT = 3'd2,  // power-up: wait for the way's power
    ST_RUN      = 3'd3,  // sequencers run
    ST_FINISH   = 3'd4,  // done pulse to the register block
    ST_QDONE    = 3'd5,  // quiesce clean complete: q_clean_done until q_clean_req falls
    ST_WB_WAIT  = 3'd6   // a clean: the writebacks in the victim buffers get their responses
  } state_e;

  state_e                       state_q;
  state_e                       state_d;

  // Command registers (datapath: loaded when a command or a quiesce clean is taken)
  maint_op_e                    op_q;
  logic       [            2:0] kind_q;
  logic       [LINE_ADDR_W-1:0] first_q;
  logic       [LINE_ADDR_W-1:0] last_q;
  logic       [ BANK_IDX_W-1:0] bank_q;
  logic       [  SET_IDX_W-1:0] set_q;
  logic       [  WAY_IDX_W-1:0] way_q;
  logic                         qclean_q;  // the running work is the quiesce clean
  logic                         incl_q;  // include locked lines

  logic                         take_cmd;
  logic                         take_qclean;

  // Decode results
  logic       [   MAX_WAYS-1:0] cfg_ways;
  logic       [   MAX_WAYS-1:0] way_bit;
  logic                         range_empty;
  logic                         kind_range;
  logic                         kind_setway;
  logic                         kind_whole;
  logic                         kind_shut;
  logic                         kind_pwrup;
  logic                         dec_noop;  // completes without bank operations
  logic                         dec_refuse;  // completes with error, no operation
  logic                         dec_lock_refuse;  // refused for way lockdown
  logic       [         NB-1:0] dec_banks;  // banks given work
  maint_req_t                   dec_req;

  logic                         start_q;  // sequencers start (pulse)
  logic       [         NB-1:0] start_banks_q;
  logic                         range_mode_q;
  maint_req_t                   single_req_q;
  logic       [    SettleW-1:0] settle_q;
  logic                         settled;

  logic       [         NB-1:0] seq_fin;
  logic       [         NB-1:0] seq_err;
  logic       [         NB-1:0] seq_wrote;
  logic       [         NB-1:0] seq_locked;
  logic       [         NB-1:0] seq_req_valid;  // operation presented to bank b
  logic       [         NB-1:0] seq_done_valid;  // completion from bank b
  logic                         all_fin;

  // Clean: write-back batching drain and the wait for write responses (below)
  logic                         clean_cmd;  // clean or clean-invalidate, not a way shutdown
  logic       [      VBV_W-1:0] vbv_q;  // entries in use in the last cycle
  logic       [      VBV_W-1:0] wb_pend_q;  // entries whose write response done waits for
  logic       [      VBV_W-1:0] wb_left;
  logic                         wb_wait;
  logic                         wb_drain_q;

  logic                         done_q;
  logic                         done_error_q;
  logic                         done_write_q;
  logic                         done_locked_q;
  logic                         busy_q;
  logic                         q_clean_done_q;
  logic       [   MAX_WAYS-1:0] way_off_q;
  logic                         cmd_ready_q;  // IDLE, registered

  // ---------------------------------------------------------------------------------------
  // Command intake
  // ---------------------------------------------------------------------------------------
  // A quiesce clean has priority over a software command; maint_hold blocks only the latter.
  assign cmd_ready   = cmd_ready_q && !maint_hold && !q_clean_req;
  assign take_cmd    = cmd_valid && cmd_ready;
  assign take_qclean = cmd_ready_q && q_clean_req && !q_clean_done_q;

  always_ff @(posedge clk) begin
    if (take_qclean) begin
      op_q   <= MOP_CLEAN;
      kind_q <= gib_regs_pkg::MKIND_WHOLE_CACHE;
      incl_q <= 1'b0;
    end else if (take_cmd) begin
      op_q    <= cmd_op;
      kind_q  <= cmd_kind;
      first_q <= cmd_first;
      last_q  <= cmd_last;
      bank_q  <= cmd_bank;
      set_q   <= cmd_set;
      way_q   <= cmd_way;
      incl_q  <= cmd_incl;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Decode (state DECODE; every input is a register)
  // ---------------------------------------------------------------------------------------
  for (genvar w = 0; w < MAX_WAYS; w++) begin : g_cfg_way
    assign cfg_ways[w] = (w < CFG.num_ways);
  end

  assign way_bit     = {{(MAX_WAYS - 1) {1'b0}}, 1'b1} << way_q;
  // The only magnitude compare of a command (34 bits), in its own cycle
  assign range_empty = (last_q < first_q);
  assign kind_range  = (kind_q == gib_regs_pkg::MKIND_RANGE);
  assign kind_setway = (kind_q == gib_regs_pkg::MKIND_SET_WAY);
  assign kind_whole  = (kind_q == gib_regs_pkg::MKIND_WHOLE_CACHE);
  assign kind_shut   = (kind_q == gib_regs_pkg::MKIND_WAY_SHUTDOWN);
  assign kind_pwrup  = (kind_q == gib_regs_pkg::MKIND_WAY_POWERUP);

  always_comb begin
    dec_noop            = 1'b0;
    dec_refuse          = 1'b0;
    dec_lock_refuse     = 1'b0;
    dec_banks           = '1;
    dec_req             = '0;
    dec_req.op          = op_q;
    dec_req.incl_locked = incl_q;
    if (kind_range) begin
      dec_noop = range_empty;
    end else if (kind_setway) begin
      dec_banks                              = '0;
      dec_banks[bank_q[cfg_bank_w(CFG)-1:0]] = 1'b1;
      dec_req.scope                          = MSCOPE_SET_WAY;
      dec_req.set                            = set_q;
      dec_req.way                            = way_q;
    end else if (kind_whole) begin
      dec_req.scope = MSCOPE_BANK_SWEEP;
    end else if (kind_shut) begin
      dec_req.op = MOP_CLEAN_INVALIDATE;
      dec_req.scope = MSCOPE_WAY_SHUTDOWN;
      dec_req.way = way_q;
      dec_noop = |(way_off_q & way_bit);
      // Refused when every other way of the configuration is already off
      dec_refuse = !dec_noop && !(|(~way_off_q & cfg_ways & ~way_bit));
      // Way lockdown: a locked way, or the last way on and unlocked, is not shut down
      dec_lock_refuse = !dec_noop &&
          ((|(lock_ways & way_bit)) || !(|(~way_off_q & cfg_ways & ~way_bit & ~lock_ways)));
      dec_refuse = dec_refuse || dec_lock_refuse;
    end else if (kind_pwrup) begin
      dec_req.op    = MOP_INVALIDATE;
      dec_req.scope = MSCOPE_WAY_POWERUP;
      dec_req.way   = way_q;
      dec_noop      = !(|(way_off_q & way_bit));
    end else begin
      // Reserved kind (the register block refuses it): complete with error
      dec_refuse = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------------------
  assign all_fin = &seq_fin;
  assign settled = (settle_q == SettleW'(PWRUP_SETTLE));

  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_IDLE: begin
        if (take_qclean || take_cmd) state_d = ST_DECODE;
      end
      ST_DECODE: begin
        if (dec_noop || dec_refuse) state_d = qclean_q ? ST_QDONE : ST_FINISH;
        else if (kind_pwrup) state_d = ST_PWR_WAIT;
        else state_d = ST_RUN;
      end
      ST_PWR_WAIT: begin
        if (settled) state_d = ST_RUN;
      end
      ST_RUN: begin
        // The start pulse is still in the sequencers in the first RUN cycle
        if (!start_q && all_fin) begin
          if (wb_wait) state_d = ST_WB_WAIT;
          else state_d = qclean_q ? ST_QDONE : ST_FINISH;
        end
      end
      ST_WB_WAIT: begin
        if (wb_left == '0) state_d = qclean_q ? ST_QDONE : ST_FINISH;
      end
      ST_FINISH: state_d = ST_IDLE;
      ST_QDONE: begin
        if (!q_clean_req) state_d = ST_IDLE;
      end
      default:   state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= ST_IDLE;
      cmd_ready_q <= 1'b0;
      busy_q      <= 1'b0;
    end else begin
      state_q     <= state_d;
      cmd_ready_q <= (state_d == ST_IDLE);
      busy_q      <= (state_d != ST_IDLE);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qclean_q <= 1'b0;
    end else if (take_qclean) begin
      qclean_q <= 1'b1;
    end else if (take_cmd) begin
      qclean_q <= 1'b0;
    end
  end

  // Sequencer start: from DECODE, or from PWR_WAIT once the way is powered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= ((state_q == ST_DECODE) && (state_d == ST_RUN)) ||
          ((state_q == ST_PWR_WAIT) && (state_d == ST_RUN));
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_DECODE) begin
      start_banks_q <= dec_banks;
      range_mode_q  <= kind_range;
      single_req_q  <= dec_req;
    end
  end

  // Power-up settle count: consecutive cycles with the way powered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if ((state_q != ST_PWR_WAIT) || !(|(way_pwr_on & way_bit))) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Clean: write-back batching drain and the wait for the writebacks' write responses
  // ---------------------------------------------------------------------------------------
  // A clean covers every write answered before it, and the data of those writes must be in
  // memory when done is reported: the lines the banks wrote back, and victims of earlier
  // evictions that write-back batching holds in the victim buffers. wb_drain makes the memory
  // interface send the held victims (a Forced trigger) for as long as the command runs. When
  // every sequencer has finished, every writeback the command started is in a victim entry
  // (a bank completes an operation only after its last pass left D2), so done waits until
  // each entry in use then has been free for a cycle: its write response has returned. Entries
  // allocated later (demand evictions) are not waited for, so the wait is bounded by the
  // write responses of at most every entry once. The banks' entry flags are registered here
  // first (an entry's flag is low for at least the cycle after its response).
  assign clean_cmd = ((op_q == MOP_CLEAN) || (op_q == MOP_CLEAN_INVALIDATE)) &&
      (kind_range || kind_setway || kind_whole);
  assign wb_wait = clean_cmd && (vbv_q != '0);
  assign wb_left = wb_pend_q & vbv_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vbv_q      <= '0;
      wb_pend_q  <= '0;
      wb_drain_q <= 1'b0;
    end else begin
      vbv_q      <= vb_valid;
      wb_pend_q  <= (state_q == ST_RUN) ? vbv_q : wb_left;
      wb_drain_q <= clean_cmd && ((state_d == ST_RUN) || (state_d == ST_WB_WAIT));
    end
  end

  assign wb_drain = wb_drain_q;

  // ---------------------------------------------------------------------------------------
  // Way power state
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      way_off_q <= '0;
    end else if ((state_q == ST_DECODE) && kind_pwrup && !dec_noop) begin
      way_off_q <= way_off_q & ~way_bit;
    end else if ((state_q == ST_RUN) && (state_d == ST_FINISH) && kind_shut) begin
      way_off_q <= way_off_q | way_bit;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q         <= 1'b0;
      done_error_q   <= 1'b0;
      done_write_q   <= 1'b0;
      done_locked_q  <= 1'b0;
      q_clean_done_q <= 1'b0;
    end else begin
      done_q <= (state_d == ST_FINISH);
      if (state_d == ST_FINISH) begin
        // Only the sequencers started by this command carry its flags
        done_error_q <= (state_q == ST_DECODE) ? dec_refuse : (|(seq_err & start_banks_q));
        done_write_q <= ((state_q == ST_RUN) || (state_q == ST_WB_WAIT)) &&
            (|(seq_wrote & start_banks_q));
        done_locked_q <= (state_q == ST_DECODE) ? dec_lock_refuse : (|(seq_locked & start_banks_q));
      end
      q_clean_done_q <= (state_d == ST_QDONE);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Per-bank sequencers
  // ---------------------------------------------------------------------------------------
  for (genvar b = 0; b < NB; b++) begin : g_bank
    gib_maint_bank_seq #(
        .CFG  (CFG),
        .BANK (b),
        .STEPS(STEPS)
    ) u_seq (
        .clk        (clk),
        .rst_n      (rst_n),
        .start      (start_q && start_banks_q[b]),
        .range_mode (range_mode_q),
        .single_req (single_req_q),
        .range_op   (op_q),
        .range_incl (incl_q),
        .range_first(first_q),
        .range_last (last_q),
        .fin        (seq_fin[b]),
        .err        (seq_err[b]),
        .wrote      (seq_wrote[b]),
        .locked     (seq_locked[b]),
        .req_valid  (seq_req_valid[b]),
        .req_ready  (maint_o[b].req_ready),
        .req        (maint_o[b].req),
        .done_valid (seq_done_valid[b]),
        .done       (maint_o[b].done)
    );

    assign maint_o[b].req_valid = seq_req_valid[b];
    assign seq_done_valid[b]    = maint_o[b].done_valid;
  end

  // Bank bits above the configuration's bank count are zero (reserved in the register map)
  logic unused;
  assign unused       = ^{bank_q};

  assign done         = done_q;
  assign done_error   = done_error_q;
  assign done_write   = done_write_q;
  assign done_locked  = done_locked_q;
  assign busy         = busy_q;
  assign q_clean_done = q_clean_done_q;
  assign way_off      = way_off_q;

endmodule
