// gib_test_recount_new: top-level tests of the dirty-line recount of a whole-bank sweep with a
//   cache-as-RAM window (Bank chapter, Events, status and power; Errors chapter, note 2; Way
//   lockdown and cache-as-RAM chapter, Maintenance) and their names, included in gib_tb_pkg
//   after the other tests.
//
// Function: includes the test classes; new_recount_test() returns the test of a +test name of
//   this group, null for any other name (gib_tb_pkg::new_test() falls back to it).
// Latency, handshakes: none.
`include "dv/top/tests/gib_test_recount_base.sv"
`include "dv/top/tests/gib_test_recount_parity.sv"
`include "dv/top/tests/gib_test_recount_release.sv"

function automatic gib_test_base new_recount_test(string name, gib_tb_env env);
  case (name)
    "recount_parity": begin
      gib_test_recount_parity t_recount_parity;
      t_recount_parity = new(env);
      return t_recount_parity;
    end
    "recount_release": begin
      gib_test_recount_release t_recount_release;
      t_recount_release = new(env);
      return t_recount_release;
    end
    default: return null;
  endcase
endfunction
