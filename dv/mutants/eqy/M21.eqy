[match *]
gold-nomatch ratio_fixed_q10
gate-nomatch ratio_fixed_q10
gold-nomatch valid_q
gate-nomatch valid_q

[collect *]
join *

[strategy sby]
use sby
depth 24
engine smtbmc bitwuzla
