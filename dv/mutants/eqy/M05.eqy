[match *]
gold-nomatch w2_dropped_q
gate-nomatch w2_dropped_q
gold-nomatch w2_valid_q
gate-nomatch w2_valid_q

[collect *]
join *

# Every register but the two above is matched, so nearly every partition is
# proved by induction of depth 1; the deeper run takes any that it leaves.
[strategy short]
use sby
depth 1
engine smtbmc bitwuzla

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
