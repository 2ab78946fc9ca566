# Extra iteration of the row search of the covariance unit's entry map. The
# function runs only while parameters are elaborated, and the extra step can
# never match for an entry below the entry count, so both sides elaborate to
# the same netlist.

[gold]
read_slang --top fg_cov_wrap {gold}
prep -top fg_cov_wrap
memory_map
opt -fast
opt_clean -purge

[gate]
read_slang --top fg_cov_wrap {gate}
prep -top fg_cov_wrap
memory_map
opt -fast
opt_clean -purge

# Names that the reader makes up differ between the two sides.
[match *]
gold-nomatch /\$.*/
gate-nomatch /\$.*/

[strategy sat]
use sat
depth 5
