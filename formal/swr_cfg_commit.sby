[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top swr_cfg_commit_fv swr_pkg.sv swr_cfg_commit.sv swr_cfg_commit_fv.sv
prep -top swr_cfg_commit_fv

[files]
../rtl/swr_pkg.sv
../rtl/swr_cfg_commit.sv
swr_cfg_commit_fv.sv
