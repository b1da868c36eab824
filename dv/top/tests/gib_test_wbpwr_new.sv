// gib_test_wbpwr_new: top-level tests of held victims against maintenance cleans, the read hit
//   latency of every burst shape, and eager write-back against the clock gate (Write-back
//   batching, Architecture and Power chapters) and their names, included in gib_tb_pkg after
//   the other tests.
//
// Function: includes the observations of the eager write-back probe and the test classes;
//   new_wbpwr_test() returns the test of a +test name of this group, null for any other name
//   (gib_tb_pkg::new_test() falls back to it).
// Latency, handshakes: none.
`include "dv/top/gib_tb_eager_obs.sv"
`include "dv/top/tests/gib_test_wbpwr_clean_held.sv"
`include "dv/top/tests/gib_test_wbpwr_hit_wrap.sv"
`include "dv/top/tests/gib_test_wbpwr_eager_gate.sv"

function automatic gib_test_base new_wbpwr_test(string name, gib_tb_env env);
  case (name)
    "wbpwr_clean_held": begin
      gib_test_wbpwr_clean_held t_clean_held;
      t_clean_held = new(env);
      return t_clean_held;
    end
    "wbpwr_hit_wrap": begin
      gib_test_wbpwr_hit_wrap t_hit_wrap;
      t_hit_wrap = new(env);
      return t_hit_wrap;
    end
    "wbpwr_eager_gate": begin
      gib_test_wbpwr_eager_gate t_eager_gate;
      t_eager_gate = new(env);
      return t_eager_gate;
    end
    default: return null;
  endcase
endfunction
