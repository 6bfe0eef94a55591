# Close retirement of the commit controller: a close stays in its bank's count
# until the detector, the DDNP unit and the LTS loop have all reported it. Bounded
# proof of depth 20 cycles, with reports of a bank at most nine closes apart.
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 20

[engines]
bmc: smtbmc bitwuzla

[script]
read_slang -D SWR_FV_JOIN --top swr_cfg_commit_fv swr_pkg.sv swr_cfg_commit.sv swr_cfg_commit_fv.sv
prep -top swr_cfg_commit_fv

[files]
../rtl/swr_pkg.sv
../rtl/swr_cfg_commit.sv
swr_cfg_commit_fv.sv
