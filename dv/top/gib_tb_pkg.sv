// gib_tb_pkg: top-level testbench classes of gib_l2c_top, one class per file.
//
// Function: scoreboard, environment and one class per test (dv/top/tests). Class files are
//   included with paths relative to the repository root. Tests are chosen by name with
//   +test=NAME in the testbench top (new_test()).
// Latency, handshakes: none.
package gib_tb_pkg;
  import gib_dv_agents_pkg::gib_dv_log;
  // Testbench arithmetic mixes 32-bit counts with 64-bit addresses on purpose.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  `include "dv/top/gib_tb_scoreboard.sv"
  `include "dv/top/gib_tb_env.sv"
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
      default: return null;
    endcase
  endfunction
endpackage
