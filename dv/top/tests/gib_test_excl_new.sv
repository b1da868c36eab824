// gib_test_excl_new: top-level tests of exclusive accesses and atomics against the snoop
//   filter and the exclusive monitor (Atomics and exclusives chapter; Snoop filter and coherent
//   ports chapter) and their names, included in gib_tb_pkg after the other tests.
//
// Function: includes the test classes; new_excl_test() returns the test of a +test name of this
//   group, null for any other name (gib_tb_pkg::new_test() falls back to it).
// Latency, handshakes: none.

function automatic gib_test_base new_excl_test(string name, gib_tb_env env);
  case (name)
    default: return null;
  endcase
endfunction
