# Jacobi unit, gold against the copy with the row's fault, through the
# synthesis wrapper. The faulty copy elaborates only with the out-of-range
# index taken as a warning. Wires and registers are paired by name and every
# pair is proved equal, so the proof covers the whole unit. The parameter
# checks of the elaboration are removed, because the induction pass has no
# model for them.
read_slang -G N={n} --top fg_jacobi_wrap {gold_files}
prep -top fg_jacobi_wrap
chformal -remove
memory_map
opt_clean
rename fg_jacobi_wrap gold
design -stash gold

read_slang -Wno-index-oob -G N={n} --top fg_jacobi_wrap {gate_files}
prep -top fg_jacobi_wrap
chformal -remove
memory_map
opt_clean
rename fg_jacobi_wrap gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
