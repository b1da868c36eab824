// gib_test_track_new: top-level tests of tracking reads against the victim buffer, memory
//   errors and cache-as-RAM windows (Snoop filter and coherent ports chapter) and their names,
//   included in gib_tb_pkg after the other tests.
//
// Function: includes the test classes; new_track_test() returns the test of a +test name of this
//   group, null for any other name (gib_tb_pkg::new_test() falls back to it).
// Latency, handshakes: none.
`include "dv/top/tests/gib_test_track_base.sv"
`include "dv/top/tests/gib_test_track_vb.sv"
`include "dv/top/tests/gib_test_track_err.sv"
`include "dv/top/tests/gib_test_track_car.sv"

function automatic gib_test_base new_track_test(string name, gib_tb_env env);
  case (name)
    "track_vb": begin
      gib_test_track_vb t_track_vb;
      t_track_vb = new(env);
      return t_track_vb;
    end
    "track_err": begin
      gib_test_track_err t_track_err;
      t_track_err = new(env);
      return t_track_err;
    end
    "track_car": begin
      gib_test_track_car t_track_car;
      t_track_car = new(env);
      return t_track_car;
    end
    default: return null;
  endcase
endfunction
