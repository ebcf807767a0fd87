# The adjustment stage of the original resets to idle and the mutant's to
# busy. A busy stage right after reset moves the reset offset (0) and a reset
# stage sum (0) into the offset, so the clock never differs. The stage and the
# offset it feeds are left unmatched so that PDR sees them in one partition.
# @ROOT@ is the repository, filled in by the command.

[options]
splitnets on

[gold]
read_slang --top ut_time -I @ROOT@/rtl/include -I @ROOT@/rtl/include/quote @ROOT@/rtl/ut_time.v @ROOT@/rtl/ut_time_hist.v @ROOT@/rtl/ut_ram_1r1w.v
prep -flatten -nordff -top ut_time
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_time
setundef -zero -init

[gate]
read_slang --top ut_time -I rtl/include -I rtl/include/quote rtl/ut_time.v rtl/ut_time_hist.v rtl/ut_ram_1r1w.v
prep -flatten -nordff -top ut_time
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_time
setundef -zero -init

[match *]
gold-nomatch *time_adjust_*
gold-nomatch *time_offset_*
gate-nomatch *time_adjust_*
gate-nomatch *time_offset_*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
xprop off
engine abc pdr
