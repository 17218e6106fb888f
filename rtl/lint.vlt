`verilator_config
// Every waiver below carries its reason.
// APB4 protection attributes are accepted and have no effect on this slave.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pdsp_csr.sv" -match "*'i_pprot'*"
// The frame unit uses only the step flag of the beat side data, the tag and frequency
// estimate are consumed upstream.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pdsp_frame_align.sv" -match "*'i_side'*"
// The NCO adds at full 32-bit fraction so that lane positions agree exactly with the
// output count, and only the upper fraction bits leave as the interpolator phase.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pdsp_tr_nco.sv" -match "*'position'*"
// The phase estimator needs only the angle of its CORDIC, not the coarse angle or magnitude.
lint_off -rule PINCONNECTEMPTY -file "*rtl/pdsp_cpe_lane.sv" -match "*'o_coarse_angle'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/pdsp_cpe_lane.sv" -match "*'o_mag'*"
// Package constants also serve the testbench and the register header, so not every
// build reads all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pdsp_pkg.sv"
// Without pdsp_cdc its block size, configuration fields and scan controls have no reader.
lint_off -rule UNUSEDPARAM -file "*rtl/pdsp_top.sv" -match "*'CDC_POINTS'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pdsp_top.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pdsp_top.sv" -match "*'acq_ctrl'*"
// Without pdsp_mon nothing reads the equalizer taps or the capture controls at the top.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pdsp_top.sv" -match "*'eq_taps'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pdsp_top.sv" -match "*'cap_*'*"
// The carrier measurement of pdsp_cdc needs only the angle of its CORDIC.
lint_off -rule PINCONNECTEMPTY -file "*rtl/pdsp_cdc_carrier_bin.sv" -match "*'o_coarse_angle'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/pdsp_cdc_carrier_bin.sv" -match "*'o_mag'*"
// The timing detector needs only the angle of its CORDIC.
lint_off -rule PINCONNECTEMPTY -file "*rtl/pdsp_tr_det_angle.sv" -match "*'o_coarse_angle'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/pdsp_tr_det_angle.sv" -match "*'o_mag'*"
// The skew and DC fields of the ingress configuration go to the converter lanes.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pdsp_ingress_loops.sv" -match "*'i_cfg'*"
