// gib_tb_maint_obs: counters of the top-level maintenance tests, written by the bound probes.
//
// Function: static counters that gib_tb_maint_eng_probe (bound to gib_maint_engine) and
//   gib_tb_maint_cov (bound to every gib_bank) update and the tests read: the free-running
//   cycle count; the cycles a software command was taken and completed; per bank the cycles
//   its last operation was taken and completed; per bank and way the lines installed and the
//   allocations reserving the way; the bank and way of each line's latest install and its
//   cycle; violations of the way shutdown rules (Maintenance engine chapter, Bank side, Way
//   shutdown: no allocation into a way from the cycle after a bank takes its shutdown, no
//   install once the shutdown is done, until its power-up is done); the race cover points
//   (a write merging into a pending MSHR of a line step's line, before or while the step
//   waits for it; a prefetch fill, or a demand fill, installed in a way being shut down). The
//   probes only observe; no count is an expected value.
// Latency, handshakes: none.
class gib_tb_maint_obs;
  localparam int unsigned NB = gib_pkg::MAX_BANKS;
  localparam int unsigned NW = gib_pkg::MAX_WAYS;

  static longint      cyc                            = 0;
  // Engine: software commands taken and completed
  static longint      cmd_cyc                        = 0;
  static longint      done_cyc                       = 0;
  static longint      cmds                           = 0;
  static longint      dones                          = 0;
  // Bank operations (the bank's maintenance interface)
  static longint      op_cyc              [NB];
  static longint      op_done_cyc         [NB];
  static longint      op_dones            [NB];
  // Installs of a new line into a way, allocations reserving a way
  static longint      installs            [NB] [NW];
  static longint      resv                [NB] [NW];
  static int unsigned inst_bank[longint];
  static int unsigned inst_way[longint];
  static longint      inst_cyc[longint];
  // Way shutdown rule violations
  static longint      viol                           = 0;
  static string       viol_first                     = "";
  // Race cover points
  static longint      cov_merge_then_step            = 0;
  static longint      cov_step_then_merge            = 0;
  static longint      cov_pf_fill_shutting           = 0;
  static longint      cov_fill_shutting              = 0;
  static longint      pf_fill_shut_lines  [ $];

  static function void violation(string what);
    viol++;
    if (viol_first == "") viol_first = $sformatf("cycle %0d: %s", cyc, what);
    if (viol <= 8) gib_dv_log::info("maint_cov", $sformatf("cycle %0d: %s", cyc, what));
  endfunction

  static function void install(int unsigned bank, int unsigned way, longint line);
    installs[bank%NB][way%NW]++;
    inst_bank[line] = bank;
    inst_way[line]  = way;
    inst_cyc[line]  = cyc;
  endfunction

  // Installs into way w summed over the banks
  static function longint way_installs(int unsigned w);
    longint n;
    n = 0;
    for (int unsigned b = 0; b < NB; b++) n += installs[b][w%NW];
    return n;
  endfunction
endclass
