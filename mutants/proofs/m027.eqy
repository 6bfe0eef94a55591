[gold]
read_slang rtl/swr_pkg.sv rtl/swr_cfg_commit.sv --top swr_cfg_commit
prep -flatten -top swr_cfg_commit

[gate]
read_slang rtl/swr_pkg.sv build/mutants/proofs/m027/rtl/swr_cfg_commit.sv --top swr_cfg_commit
prep -flatten -top swr_cfg_commit

# Only the default of active_id_match differs. It is read only when a bank is
# active, so that net and the ones that say so stay unmatched, which keeps the
# relation inside one partition. Equal ports of swr_cfg_commit make the whole
# cfg unit equal.
[match *]
gold-nomatch active_id_match
gold-nomatch have_active
gold-nomatch is_active

[strategy sat]
use sat
depth 5
