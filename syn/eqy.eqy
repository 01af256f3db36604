# =============================================================================
# eqy.eqy : one unit at two RTL revisions, for eqy
# =============================================================================
# The make target fills in the two rtl folders, the unit and its parameters.
# Only ports and flop outputs keep their names, so the designs are matched
# and cut at their state alone. A variable assigned again in a loop would
# otherwise match by name at its last value, and the partitions that read an
# earlier value would fail.

[gold]
read_slang --ignore-assertions -F @GOLD@/@UNIT@.f --top @UNIT@ @PARAMS@
prep -top @UNIT@
rename -hide w:* x:* %d t:$*dff* %x:+[Q] t:$*dff* %d %d

[gate]
read_slang --ignore-assertions -F @GATE@/@UNIT@.f --top @UNIT@ @PARAMS@
prep -top @UNIT@
rename -hide w:* x:* %d t:$*dff* %x:+[Q] t:$*dff* %d %d

[strategy sat]
use sat
depth 5
timeout 600

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
timeout 1800
