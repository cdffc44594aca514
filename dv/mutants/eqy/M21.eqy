# The fault changes ratio_fixed_q14 only at a shift of exactly -31, from the top bit of
# ratio_q13 to zero. Either value lies below the noise floor, so noise_fixed_q15 is the
# same. The ratio register is left unmatched, and so is bit 14 of the valid chain, which
# enables the noise stage. That bit is a copy of bit 13 one cycle later, so inside the
# partition the noise stage reads only a ratio loaded in the cycle before, from the same
# matched inputs on both sides, and induction of depth 3 closes.
[script]
splitnets w:valid_q

[match *]
gold-nomatch ratio_fixed_q14
gate-nomatch ratio_fixed_q14
gold-nomatch valid_q[14]
gate-nomatch valid_q[14]

[collect *]
join *

[strategy short]
use sby
depth 1
engine smtbmc bitwuzla

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
