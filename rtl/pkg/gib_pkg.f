rtl/pkg/gib_pkg.sv
