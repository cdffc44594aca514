# Every register is matched, so each partition is combinational and induction of
# depth 1 proves it; the deeper run takes any that it leaves.
[collect *]
join *

[strategy short]
use sby
depth 1
engine smtbmc bitwuzla

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
