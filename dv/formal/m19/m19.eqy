# Deliberate test bug M19: a default overwritten on every path that reaches the output
[gold]
read_slang gold.sv --top cone
prep -top cone

[gate]
read_slang gate.sv --top cone
prep -top cone

# Internal signals are not cut points, so the proof sees the whole cone
[match cone]
gold-nomatch magnitude_or
gold-nomatch length
gold-nomatch shift
gate-nomatch magnitude_or
gate-nomatch length
gate-nomatch shift

[strategy sat]
use sat
depth 1
