dv/cut/sc_cut_pkg.sv
dv/cut/sc_cut_twiddle_pkg.sv
dv/cut/sc_cut_cic.sv
dv/cut/sc_cut_decimator.sv
dv/cut/sc_cut_butterfly.sv
dv/cut/sc_cut.sv
