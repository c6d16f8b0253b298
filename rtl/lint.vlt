`verilator_config
// File names follow the one-module-per-file rule; checker files hold several binds
lint_off -rule DECLFILENAME -file "*dv/sva/*"
// The garbage collector's ports are tied off until that unit is built, so its
// outputs have no reader yet and its register inputs are unused
lint_off -rule UNUSEDSIGNAL -file "*bft_top.v" -match "*gc_*"
lint_off -rule UNUSEDSIGNAL -file "*bft_top.v" -match "*gcr_ready*"
lint_off -rule UNUSEDSIGNAL -file "*bft_top.v" -match "*reg_gc_buf_*"
lint_off -rule UNUSEDSIGNAL -file "*bft_top.v" -match "*gst_*"
