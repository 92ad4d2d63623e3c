+incdir+../../../rtl/include
../../../rtl/ub_pkg.sv
../../../rtl/ub_freq_track.sv
tb_ub_freq_track.sv
