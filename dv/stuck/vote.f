rtl/pkg/chw_pkg.sv
rtl/compute/chw_drain_vote.sv
