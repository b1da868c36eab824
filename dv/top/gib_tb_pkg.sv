// gib_tb_pkg: top-level testbench classes of gib_l2c_top, one class per file.
//
// Function: scoreboard, environment and one class per test (dv/top/tests). Class files are
//   included with paths relative to the repository root. Tests are chosen by name with
//   +test=NAME in the testbench top (new_test()).
// Latency, handshakes: none.
package gib_tb_pkg;
  import gib_dv_agents_pkg::gib_dv_log;
  import gib_dv_model_pkg::gib_ref_atomic;
  import gib_dv_agents_pkg::gib_axi_txn;
  // Testbench arithmetic mixes 32-bit counts with 64-bit addresses on purpose.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  `include "dv/top/gib_tb_scoreboard.sv"
  // L1 models of the coherent ports (snoop filter chapter) and their coherence checker
  typedef class gib_tb_env;
  typedef class gib_tb_atomic_obs;
  `include "dv/agents/gib_ace_l1_op.sv"
  `include "dv/agents/gib_ace_l1_obs.sv"
  `include "dv/agents/gib_ace_l1.sv"
  `include "dv/top/gib_tb_coh_chk.sv"
  `include "dv/top/gib_tb_env.sv"
  `include "dv/top/gib_tb_pf_mon.sv"
  /* verilator lint_off UNSIGNED */
  typedef class gib_ref_pf_hist;
  `include "dv/model/gib_ref_pf_itab.sv"
  `include "dv/model/gib_ref_pf_hist.sv"
  `include "dv/model/gib_ref_pf_dt.sv"
  `include "dv/model/gib_ref_pf_throttle.sv"
  `include "dv/model/gib_ref_pf_qbuf.sv"
  `include "dv/model/gib_ref_pf_vah.sv"
  `include "dv/model/gib_ref_prefetch.sv"
  /* verilator lint_on UNSIGNED */
  `include "dv/top/gib_tb_pf_check.sv"
  `include "dv/top/gib_tb_vah_win_mon.sv"
  `include "dv/top/gib_tb_pwr_obs.sv"
  `include "dv/top/gib_tb_xbar_stats.sv"
  `include "dv/top/gib_tb_atomic_rate.sv"
  `include "dv/top/gib_tb_bw_mon.sv"
  `include "dv/top/gib_tb_bw_stream.sv"
  `include "dv/top/gib_tb_err_inj.sv"
  `include "dv/top/gib_tb_dir_inj.sv"
  `include "dv/top/tests/gib_test_base.sv"
  `include "dv/top/tests/gib_test_smoke.sv"
  `include "dv/top/tests/gib_test_random.sv"
  `include "dv/top/tests/gib_test_memerr.sv"
  `include "dv/top/tests/gib_test_reset.sv"
  `include "dv/top/tests/gib_test_tieoff.sv"
  `include "dv/top/tests/gib_test_evict.sv"
  `include "dv/top/tests/gib_test_victim_poison.sv"
  `include "dv/top/tests/gib_test_perf_hit_latency.sv"
  `include "dv/top/tests/gib_test_perf_hit_bw.sv"
  `include "dv/top/tests/gib_test_perf_miss_bw.sv"
  `include "dv/top/tests/gib_test_perf_wr_bw.sv"
  `include "dv/top/tests/gib_test_arstall.sv"
  `include "dv/top/tests/gib_test_pf_base.sv"
  `include "dv/top/tests/gib_test_perf_prefetch.sv"
  `include "dv/top/tests/gib_test_pf_race.sv"
  `include "dv/top/tests/gib_test_pf_part.sv"
  `include "dv/top/tests/gib_test_pf_nopf.sv"
  `include "dv/top/tests/gib_test_pf_ways.sv"
  `include "dv/top/gib_tb_atomic_obs.sv"
  `include "dv/top/tests/gib_test_atomic_base.sv"
  `include "dv/top/tests/gib_test_atomic_counters.sv"
  `include "dv/top/tests/gib_test_excl_spinlock.sv"
  `include "dv/top/tests/gib_test_atomic_cas.sv"
  `include "dv/top/tests/gib_test_atomic_miss.sv"
  `include "dv/top/tests/gib_test_atomic_random.sv"
  `include "dv/top/tests/gib_test_atomic_illegal.sv"
  `include "dv/top/tests/gib_test_perf_atomic.sv"
  `include "dv/top/tests/gib_test_apb_base.sv"
  `include "dv/top/tests/gib_test_apb_regs.sv"
  `include "dv/top/tests/gib_test_apb_errors.sv"
  `include "dv/top/tests/gib_test_apb_counters.sv"
  `include "dv/top/tests/gib_test_apb_config.sv"
  `include "dv/top/tests/gib_test_perf_hit_narrow.sv"
  `include "dv/top/tests/gib_test_bw_base.sv"
  `include "dv/top/tests/gib_test_bw_cap.sv"
  `include "dv/top/tests/gib_test_bw_min.sv"
  `include "dv/top/tests/gib_test_bw_soft.sv"
  `include "dv/top/tests/gib_test_bw_change.sv"
  `include "dv/top/tests/gib_test_bw_counters.sv"
  `include "dv/top/tests/gib_test_bw_irq.sv"
  `include "dv/top/tests/gib_test_bw_prefetch.sv"
  `include "dv/top/tests/gib_test_bw_regs.sv"
  `include "dv/top/tests/gib_test_bw_random.sv"
  `include "dv/top/tests/gib_test_maint_base.sv"
  `include "dv/top/tests/gib_test_maint_clean.sv"
  `include "dv/top/tests/gib_test_maint_clean_read.sv"
  `include "dv/top/tests/gib_test_maint_inval.sv"
  `include "dv/top/tests/gib_test_maint_traffic.sv"
  `include "dv/top/gib_tb_maint_obs.sv"
  `include "dv/top/tests/gib_test_maint_ops.sv"
  `include "dv/top/tests/gib_test_maint_setway.sv"
  `include "dv/top/tests/gib_test_maint_whole.sv"
  `include "dv/top/tests/gib_test_maint_way.sv"
  `include "dv/top/tests/gib_test_maint_way_noen.sv"
  `include "dv/top/tests/gib_test_maint_race_merge.sv"
  `include "dv/top/tests/gib_test_maint_race_pfway.sv"
  `include "dv/top/tests/gib_test_perf_hit_latency_gated.sv"
  `include "dv/top/tests/gib_test_pwr_base.sv"
  `include "dv/top/tests/gib_test_perf_clock_gate.sv"
  `include "dv/top/tests/gib_test_perf_qaccept.sv"
  `include "dv/top/tests/gib_test_qch_deny.sv"
  `include "dv/top/tests/gib_test_qch_traffic.sv"
  `include "dv/top/tests/gib_test_retention.sv"
  `include "dv/top/tests/gib_test_qch_race.sv"
  `include "dv/top/tests/gib_test_vahint_base.sv"
  `include "dv/top/tests/gib_test_perf_vahint.sv"
  `include "dv/top/tests/gib_test_vahint_ops.sv"
  `include "dv/top/tests/gib_test_vahint_inval.sv"
  `include "dv/top/tests/gib_test_vahint_window.sv"
  `include "dv/top/tests/gib_test_vahint_latency.sv"
  `include "dv/top/gib_tb_lock_obs.sv"
  `include "dv/top/tests/gib_test_lock_thrash.sv"
  `include "dv/top/tests/gib_test_lock_base.sv"
  `include "dv/top/tests/gib_test_lock_boot.sv"
  `include "dv/top/tests/gib_test_lock_survive.sv"
  `include "dv/top/tests/gib_test_lock_fetch.sv"
  `include "dv/top/tests/gib_test_lock_errors.sv"
  `include "dv/top/tests/gib_test_lock_qch.sv"
  `include "dv/top/tests/gib_test_lock_clean_recount.sv"
  `include "dv/top/tests/gib_test_lock_maint_clean.sv"
  `include "dv/top/tests/gib_test_qret_lock_deny.sv"
  `include "dv/top/tests/gib_test_dirty_base.sv"
  `include "dv/top/tests/gib_test_dirty_win_mid.sv"
  `include "dv/top/tests/gib_test_dirty_qclean_win.sv"
  `include "dv/top/tests/gib_test_system.sv"
  `include "dv/top/tests/gib_test_qch_race_sweep.sv"
  `include "dv/top/tests/gib_test_qch_reset.sv"
  `include "dv/top/tests/gib_test_atomic_dirty_ue.sv"
  `include "dv/top/tests/gib_test_pwr_wake.sv"
  `include "dv/top/tests/gib_test_err_sat.sv"
  `include "dv/top/tests/gib_test_qch_exit_abort.sv"
  `include "dv/top/tests/gib_test_qch_clean_cases.sv"
  `include "dv/top/gib_tb_wbatch_obs.sv"
  `include "dv/top/gib_tb_wb_mon.sv"
  `include "dv/top/tests/gib_test_wbatch_base.sv"
  `include "dv/top/tests/gib_test_perf_wbatch.sv"
  `include "dv/top/tests/gib_test_wbatch_trig.sv"
  `include "dv/top/tests/gib_test_wbatch_probe.sv"
  `include "dv/top/tests/gib_test_wbatch_serve.sv"
  `include "dv/top/tests/gib_test_wbatch_reset.sv"
  `include "dv/top/tests/gib_test_wbatch_qch.sv"
  `include "dv/top/tests/gib_test_wbatch_memerr.sv"
  `include "dv/top/tests/gib_test_wbatch_eager.sv"
  `include "dv/top/tests/gib_test_wbatch_regs.sv"
  `include "dv/top/tests/gib_test_snoop_new.sv"
  `include "dv/top/tests/gib_test_snoop_l1new.sv"
  `include "dv/top/tests/gib_test_track_new.sv"
  `include "dv/top/tests/gib_test_excl_new.sv"
  `include "dv/top/tests/gib_test_wbpwr_new.sv"
  `include "dv/top/tests/gib_test_parity_new.sv"
  `include "dv/top/tests/gib_test_refetch_new.sv"
  `include "dv/top/tests/gib_test_refetch_poison_ue.sv"
  `include "dv/top/tests/gib_test_vbheld_new.sv"
  `include "dv/top/tests/gib_test_system_coh_new.sv"
  `include "dv/top/tests/gib_test_snperr_new.sv"
  `include "dv/top/tests/gib_test_snqch_new.sv"
  `include "dv/top/tests/gib_test_recount_new.sv"
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

  // The test of a +test name; null for an unknown name
  function automatic gib_test_base new_test(string name, gib_tb_env env);
    gib_test_smoke            t_smoke;
    gib_test_random           t_random;
    gib_test_memerr           t_memerr;
    gib_test_reset            t_reset;
    gib_test_tieoff           t_tieoff;
    gib_test_evict            t_evict;
    gib_test_victim_poison    t_vpoison;
    gib_test_perf_hit_latency t_hit_lat;
    gib_test_perf_hit_bw      t_hit_bw;
    gib_test_perf_miss_bw     t_miss_bw;
    gib_test_perf_wr_bw       t_wr_bw;
    gib_test_arstall          t_arstall;
    gib_test_perf_prefetch    t_perf_pf;
    gib_test_pf_race          t_pf_race;
    gib_test_pf_part          t_pf_part;
    gib_test_pf_nopf          t_pf_nopf;
    gib_test_pf_ways          t_pf_ways;
    gib_test_atomic_counters  t_atomic_counters;
    gib_test_excl_spinlock    t_excl_spinlock;
    gib_test_atomic_cas       t_atomic_cas;
    gib_test_atomic_miss      t_atomic_miss;
    gib_test_atomic_random    t_atomic_random;
    gib_test_atomic_illegal   t_atomic_illegal;
    gib_test_perf_atomic      t_perf_atomic;
    gib_test_apb_regs         t_apb_regs;
    gib_test_apb_errors       t_apb_errors;
    gib_test_apb_counters     t_apb_counters;
    gib_test_apb_config       t_apb_config;
    gib_test_perf_hit_narrow  t_hit_narrow;
    gib_test_maint_clean_read t_clean_read;
    gib_test_maint_clean      t_maint_clean;
    gib_test_maint_inval      t_maint_inval;
    gib_test_maint_traffic    t_maint_traffic;
    gib_test_maint_setway     t_maint_setway;
    gib_test_maint_whole      t_maint_whole;
    gib_test_maint_way        t_maint_way;
    gib_test_maint_way_noen   t_maint_way_noen;
    gib_test_maint_race_merge t_maint_race_merge;
    gib_test_maint_race_pfway t_maint_race_pfway;
    gib_test_perf_clock_gate  t_perf_clock_gate;
    gib_test_perf_qaccept     t_perf_qaccept;
    gib_test_qch_deny         t_qch_deny;
    gib_test_qch_traffic      t_qch_traffic;
    gib_test_retention        t_retention;
    gib_test_qch_race         t_qch_race;
    case (name)
      "smoke": begin
        t_smoke = new(env);
        return t_smoke;
      end
      "random": begin
        t_random = new(env);
        return t_random;
      end
      "memerr": begin
        t_memerr = new(env);
        return t_memerr;
      end
      "reset": begin
        t_reset = new(env);
        return t_reset;
      end
      "tieoff": begin
        t_tieoff = new(env);
        return t_tieoff;
      end
      "evict": begin
        t_evict = new(env);
        return t_evict;
      end
      "victim_poison": begin
        t_vpoison = new(env);
        return t_vpoison;
      end
      "perf_hit_latency": begin
        t_hit_lat = new(env);
        return t_hit_lat;
      end
      "perf_hit_bw": begin
        t_hit_bw = new(env);
        return t_hit_bw;
      end
      "perf_miss_bw": begin
        t_miss_bw = new(env);
        return t_miss_bw;
      end
      "perf_wr_bw": begin
        t_wr_bw = new(env);
        return t_wr_bw;
      end
      "arstall": begin
        t_arstall = new(env);
        return t_arstall;
      end
      "perf_prefetch": begin
        t_perf_pf = new(env);
        return t_perf_pf;
      end
      "pf_race": begin
        t_pf_race = new(env);
        return t_pf_race;
      end
      "pf_part": begin
        t_pf_part = new(env);
        return t_pf_part;
      end
      "pf_nopf": begin
        t_pf_nopf = new(env);
        return t_pf_nopf;
      end
      "pf_ways": begin
        t_pf_ways = new(env);
        return t_pf_ways;
      end
      "apb_regs": begin
        t_apb_regs = new(env);
        return t_apb_regs;
      end
      "apb_errors": begin
        t_apb_errors = new(env);
        return t_apb_errors;
      end
      "apb_counters": begin
        t_apb_counters = new(env);
        return t_apb_counters;
      end
      "apb_config": begin
        t_apb_config = new(env);
        return t_apb_config;
      end
      "perf_hit_narrow": begin
        t_hit_narrow = new(env);
        return t_hit_narrow;
      end
      "maint_clean_read": begin
        t_clean_read = new(env);
        return t_clean_read;
      end
      "atomic_counters": begin
        t_atomic_counters = new(env);
        return t_atomic_counters;
      end
      "excl_spinlock": begin
        t_excl_spinlock = new(env);
        return t_excl_spinlock;
      end
      "atomic_cas": begin
        t_atomic_cas = new(env);
        return t_atomic_cas;
      end
      "atomic_miss": begin
        t_atomic_miss = new(env);
        return t_atomic_miss;
      end
      "atomic_random": begin
        t_atomic_random = new(env);
        return t_atomic_random;
      end
      "atomic_illegal": begin
        t_atomic_illegal = new(env);
        return t_atomic_illegal;
      end
      "perf_atomic": begin
        t_perf_atomic = new(env);
        return t_perf_atomic;
      end
      "maint_clean": begin
        t_maint_clean = new(env);
        return t_maint_clean;
      end
      "maint_inval": begin
        t_maint_inval = new(env);
        return t_maint_inval;
      end
      "maint_traffic": begin
        t_maint_traffic = new(env);
        return t_maint_traffic;
      end
      "maint_setway": begin
        t_maint_setway = new(env);
        return t_maint_setway;
      end
      "maint_whole": begin
        t_maint_whole = new(env);
        return t_maint_whole;
      end
      "maint_way": begin
        t_maint_way = new(env);
        return t_maint_way;
      end
      "maint_way_noen": begin
        t_maint_way_noen = new(env);
        return t_maint_way_noen;
      end
      "maint_race_merge": begin
        t_maint_race_merge = new(env);
        return t_maint_race_merge;
      end
      "maint_race_pfway": begin
        t_maint_race_pfway = new(env);
        return t_maint_race_pfway;
      end
      "perf_hit_latency_gated": begin
        gib_test_perf_hit_latency_gated t_hit_lat_gated;
        t_hit_lat_gated = new(env);
        return t_hit_lat_gated;
      end
      "perf_clock_gate": begin
        t_perf_clock_gate = new(env);
        return t_perf_clock_gate;
      end
      "perf_qaccept": begin
        t_perf_qaccept = new(env);
        return t_perf_qaccept;
      end
      "qch_deny": begin
        t_qch_deny = new(env);
        return t_qch_deny;
      end
      "qch_traffic": begin
        t_qch_traffic = new(env);
        return t_qch_traffic;
      end
      "retention": begin
        t_retention = new(env);
        return t_retention;
      end
      "qch_race": begin
        t_qch_race = new(env);
        return t_qch_race;
      end
      "perf_vahint": begin
        gib_test_perf_vahint t_perf_vahint;
        t_perf_vahint = new(env);
        return t_perf_vahint;
      end
      "vahint_ops": begin
        gib_test_vahint_ops t_vahint_ops;
        t_vahint_ops = new(env);
        return t_vahint_ops;
      end
      "vahint_inval": begin
        gib_test_vahint_inval t_vahint_inval;
        t_vahint_inval = new(env);
        return t_vahint_inval;
      end
      "vahint_window": begin
        gib_test_vahint_window t_vahint_window;
        t_vahint_window = new(env);
        return t_vahint_window;
      end
      "vahint_latency": begin
        gib_test_vahint_latency t_vahint_latency;
        t_vahint_latency = new(env);
        return t_vahint_latency;
      end
      "bw_cap": begin
        gib_test_bw_cap t_bw_cap;
        t_bw_cap = new(env);
        return t_bw_cap;
      end
      "bw_min": begin
        gib_test_bw_min t_bw_min;
        t_bw_min = new(env);
        return t_bw_min;
      end
      "bw_soft": begin
        gib_test_bw_soft t_bw_soft;
        t_bw_soft = new(env);
        return t_bw_soft;
      end
      "bw_change": begin
        gib_test_bw_change t_bw_change;
        t_bw_change = new(env);
        return t_bw_change;
      end
      "bw_counters": begin
        gib_test_bw_counters t_bw_counters;
        t_bw_counters = new(env);
        return t_bw_counters;
      end
      "bw_irq": begin
        gib_test_bw_irq t_bw_irq;
        t_bw_irq = new(env);
        return t_bw_irq;
      end
      "bw_prefetch": begin
        gib_test_bw_prefetch t_bw_prefetch;
        t_bw_prefetch = new(env);
        return t_bw_prefetch;
      end
      "bw_random": begin
        gib_test_bw_random t_bw_random;
        t_bw_random = new(env);
        return t_bw_random;
      end
      "bw_regs": begin
        gib_test_bw_regs t_bw_regs;
        t_bw_regs = new(env);
        return t_bw_regs;
      end
      "lock_boot": begin
        gib_test_lock_boot t_lock_boot;
        t_lock_boot = new(env);
        return t_lock_boot;
      end
      "lock_survive": begin
        gib_test_lock_survive t_lock_survive;
        t_lock_survive = new(env);
        return t_lock_survive;
      end
      "lock_fetch": begin
        gib_test_lock_fetch t_lock_fetch;
        t_lock_fetch = new(env);
        return t_lock_fetch;
      end
      "lock_errors": begin
        gib_test_lock_errors t_lock_errors;
        t_lock_errors = new(env);
        return t_lock_errors;
      end
      "lock_qch": begin
        gib_test_lock_qch t_lock_qch;
        t_lock_qch = new(env);
        return t_lock_qch;
      end
      "lock_clean_recount": begin
        gib_test_lock_clean_recount t_lock_clean_recount;
        t_lock_clean_recount = new(env);
        return t_lock_clean_recount;
      end
      "lock_maint_clean": begin
        gib_test_lock_maint_clean t_lock_maint_clean;
        t_lock_maint_clean = new(env);
        return t_lock_maint_clean;
      end
      "qret_lock_deny": begin
        gib_test_qret_lock_deny t_qret_lock_deny;
        t_qret_lock_deny = new(env);
        return t_qret_lock_deny;
      end
      "dirty_win_mid": begin
        gib_test_dirty_win_mid t_dirty_win_mid;
        t_dirty_win_mid = new(env);
        return t_dirty_win_mid;
      end
      "dirty_qclean_win": begin
        gib_test_dirty_qclean_win t_dirty_qclean_win;
        t_dirty_qclean_win = new(env);
        return t_dirty_qclean_win;
      end
      "qch_race_sweep": begin
        gib_test_qch_race_sweep t_qch_race_sweep;
        t_qch_race_sweep = new(env);
        return t_qch_race_sweep;
      end
      "qch_reset": begin
        gib_test_qch_reset t_qch_reset;
        t_qch_reset = new(env);
        return t_qch_reset;
      end
      "atomic_dirty_ue": begin
        gib_test_atomic_dirty_ue t_atomic_dirty_ue;
        t_atomic_dirty_ue = new(env);
        return t_atomic_dirty_ue;
      end
      "pwr_wake": begin
        gib_test_pwr_wake t_pwr_wake;
        t_pwr_wake = new(env);
        return t_pwr_wake;
      end
      "err_sat": begin
        gib_test_err_sat t_err_sat;
        t_err_sat = new(env);
        return t_err_sat;
      end
      "qch_exit_abort": begin
        gib_test_qch_exit_abort t_qch_exit_abort;
        t_qch_exit_abort = new(env);
        return t_qch_exit_abort;
      end
      "qch_clean_cases": begin
        gib_test_qch_clean_cases t_qch_clean_cases;
        t_qch_clean_cases = new(env);
        return t_qch_clean_cases;
      end
      "system": begin
        gib_test_system t_system;
        t_system = new(env);
        return t_system;
      end
      "perf_wbatch": begin
        gib_test_perf_wbatch t_perf_wbatch;
        t_perf_wbatch = new(env);
        return t_perf_wbatch;
      end
      "wbatch_trig": begin
        gib_test_wbatch_trig t_wbatch_trig;
        t_wbatch_trig = new(env);
        return t_wbatch_trig;
      end
      "wbatch_probe": begin
        gib_test_wbatch_probe t_wbatch_probe;
        t_wbatch_probe = new(env);
        return t_wbatch_probe;
      end
      "wbatch_serve": begin
        gib_test_wbatch_serve t_wbatch_serve;
        t_wbatch_serve = new(env);
        return t_wbatch_serve;
      end
      "wbatch_reset": begin
        gib_test_wbatch_reset t_wbatch_reset;
        t_wbatch_reset = new(env);
        return t_wbatch_reset;
      end
      "wbatch_qch": begin
        gib_test_wbatch_qch t_wbatch_qch;
        t_wbatch_qch = new(env);
        return t_wbatch_qch;
      end
      "wbatch_memerr": begin
        gib_test_wbatch_memerr t_wbatch_memerr;
        t_wbatch_memerr = new(env);
        return t_wbatch_memerr;
      end
      "wbatch_eager": begin
        gib_test_wbatch_eager t_wbatch_eager;
        t_wbatch_eager = new(env);
        return t_wbatch_eager;
      end
      "wbatch_regs": begin
        gib_test_wbatch_regs t_wbatch_regs;
        t_wbatch_regs = new(env);
        return t_wbatch_regs;
      end
      "refetch_poison_ue": begin
        gib_test_refetch_poison_ue t_refetch_poison_ue;
        t_refetch_poison_ue = new(env);
        return t_refetch_poison_ue;
      end
      default: begin
        gib_test_base t_snoop;
        t_snoop = new_snoop_test(name, env);
        if (t_snoop == null) t_snoop = new_snoop_l1_test(name, env);
        if (t_snoop == null) t_snoop = new_track_test(name, env);
        if (t_snoop == null) t_snoop = new_refetch_test(name, env);
        if (t_snoop == null) t_snoop = new_excl_test(name, env);
        if (t_snoop == null) t_snoop = new_wbpwr_test(name, env);
        if (t_snoop == null) t_snoop = new_parity_test(name, env);
        if (t_snoop == null) t_snoop = new_vbheld_test(name, env);
        if (t_snoop == null) t_snoop = new_syscoh_test(name, env);
        if (t_snoop == null) t_snoop = new_snperr_test(name, env);
        if (t_snoop == null) t_snoop = new_snqch_test(name, env);
        if (t_snoop == null) t_snoop = new_recount_test(name, env);
        return t_snoop;
      end
    endcase
  endfunction
endpackage
