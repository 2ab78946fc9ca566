# First valid bit of the shift insert tied low in the valley list. Slot 0
# takes a key only when it is the lead slot, so the tied bit is never read.
# The list is proved at the depth and key width of the candidate pool.

[gold]
read_slang -G DEPTH=24 -G KEY_W=64 -G TAG_W=4 -G MATCH_W=32 --top fg_valley_list {gold}
prep -top fg_valley_list
opt -fast
opt_clean -purge

[gate]
read_slang -G DEPTH=24 -G KEY_W=64 -G TAG_W=4 -G MATCH_W=32 --top fg_valley_list {gate}
prep -top fg_valley_list
opt -fast
opt_clean -purge

# Names that the reader makes up differ between the two sides.
[match *]
gold-nomatch /\$.*/
gate-nomatch /\$.*/

[strategy sat]
use sat
depth 5
