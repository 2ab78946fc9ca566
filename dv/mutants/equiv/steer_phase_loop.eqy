# Extra iteration of the phase generate loop in the steering unit. The gate
# reads turn_q[K] and writes steer.c[K] and steer.s[K], all out of range, so
# the index warning of the reader is turned off for both sides.

[gold]
read_slang -Wno-index-oob --top fg_steer_wrap {gold}
prep -top fg_steer_wrap
memory_map
opt -fast
opt_clean -purge

[gate]
read_slang -Wno-index-oob --top fg_steer_wrap {gate}
prep -top fg_steer_wrap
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
