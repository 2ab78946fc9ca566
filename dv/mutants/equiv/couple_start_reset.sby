# Reset value of the phase-0 start of the coupling correction. The faulty
# copy starts a rotation in the first clock after reset with no beat, and
# both copies must give the same coupled beats from reset. The samples of
# the coupled beat are compared only while cal.valid is high, the other
# outputs in every clock. The proof is by induction over 20 clocks.

[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

# Both sides read one copy of the multipliers (see run_miter.py), and every
# product is cut into a free value, so the proof holds for any products.
[script]
read_rtlil miter.il
opt_clean
cutpoint t:$mul
opt_clean
