`verilator_config
// File names follow the one-module-per-file rule; checker files hold several binds
lint_off -rule DECLFILENAME -file "*/dv/sva/*"
