# Deliberate test bug M16: the logical shift changes only bits that the sample width drops
[gold]
read_slang gold.sv --top cone
prep -top cone

[gate]
read_slang gate.sv --top cone
prep -top cone


[strategy sat]
use sat
depth 1
