// gib_test_excl_new: top-level tests of exclusive accesses and atomics against the snoop
//   filter and the exclusive monitor (Atomics and exclusives chapter; Snoop filter and coherent
//   ports chapter) and their names, included in gib_tb_pkg after the other tests.
//
// Function: includes the test classes; new_excl_test() returns the test of a +test name of this
//   group, null for any other name (gib_tb_pkg::new_test() falls back to it).
// Latency, handshakes: none.
`include "dv/top/tests/gib_test_excl_base.sv"
`include "dv/top/tests/gib_test_excl_coh_write.sv"
`include "dv/top/tests/gib_test_excl_coh_read.sv"
`include "dv/top/tests/gib_test_excl_atomic_rack.sv"
`include "dv/top/tests/gib_test_excl_maint_inval.sv"
`include "dv/top/tests/gib_test_excl_id_banks.sv"

function automatic gib_test_base new_excl_test(string name, gib_tb_env env);
  case (name)
    "excl_coh_write": begin
      gib_test_excl_coh_write t_excl_coh_write;
      t_excl_coh_write = new(env);
      return t_excl_coh_write;
    end
    "excl_coh_read": begin
      gib_test_excl_coh_read t_excl_coh_read;
      t_excl_coh_read = new(env);
      return t_excl_coh_read;
    end
    "excl_atomic_rack": begin
      gib_test_excl_atomic_rack t_excl_atomic_rack;
      t_excl_atomic_rack = new(env);
      return t_excl_atomic_rack;
    end
    "excl_maint_inval": begin
      gib_test_excl_maint_inval t_excl_maint_inval;
      t_excl_maint_inval = new(env);
      return t_excl_maint_inval;
    end
    "excl_id_banks": begin
      gib_test_excl_id_banks t_excl_id_banks;
      t_excl_id_banks = new(env);
      return t_excl_id_banks;
    end
    default: return null;
  endcase
endfunction
