[gold]
read_slang rtl/swr_pkg.sv rtl/swr_tad.sv --top swr_tad
prep -flatten -top swr_tad
memory_map
sim -clock clk -resetn rst_n -rstlen 5 -n 2 -w

[gate]
read_slang rtl/swr_pkg.sv build/mutants/proofs/m035/rtl/swr_tad.sv --top swr_tad
prep -flatten -top swr_tad
memory_map
sim -clock clk -resetn rst_n -rstlen 5 -n 2 -w

# Only the reset value of open_q differs. It matters only until the first
# sector start reaches the counts, and until then the counts are zero, no stop
# can come and a live report equals an empty one. That relation spans the
# marker pipeline, the begin flags and the counts, so those stay unmatched and
# the output partitions are merged, because the counts read the erase port
# directly. The reset simulation gives every flop its reset value as the
# initial state. The datapath and the record store stay matched.
[match *]
gold-nomatch in_sector_q
gold-nomatch first_pending_q
gold-nomatch start_c
gold-nomatch load_c
gold-nomatch word_c
gold-nomatch stop_c
gold-nomatch mark_c
gold-nomatch mark_s1
gold-nomatch mark_s2
gold-nomatch mark_d1
gold-nomatch mark_d2
gold-nomatch ta_begin_c
gold-nomatch ta_begin_s2
gold-nomatch ta_begin_d1
gold-nomatch ta_begin_d2
gold-nomatch md_begin_c
gold-nomatch md_begin_s2
gold-nomatch md_begin_d1
gold-nomatch md_begin_d2
gold-nomatch flagged_c
gold-nomatch ta_count_q
gold-nomatch md_count_q
gold-nomatch words_q
gold-nomatch count_seq_q
gold-nomatch open_q
gold-nomatch reported_q
gold-nomatch head
gold-nomatch found
gold-nomatch live
gold-nomatch keep
gold-nomatch full
gold-nomatch push
gold-nomatch drop
gold-nomatch write_ptr_q
gold-nomatch read_ptr_q
gold-nomatch count_q
gold-nomatch lost_q
gold-nomatch lost_seq_q
gold-nomatch report_q

[partition *]
merge tad_*

[strategy pdr]
use sby
engine abc pdr
depth 40
