[match *]
gold-nomatch w2_dropped_q
gate-nomatch w2_dropped_q
gold-nomatch w2_valid_q
gate-nomatch w2_valid_q

[collect *]
join *

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
