# Deliberate test bug M42 counts the window fill down instead of up. From
# reset both counts reach WINDOW - 1 after WINDOW - 1 valid blocks and hold
# there, because 2^FILL_W - (WINDOW - 1) = WINDOW - 1 at every window length
# of FS_WINDOW_BLOCKS, so the full flag, the only use of the count, is
# unchanged. The counts differ, so the copy of the mutated cone names its
# count apart and the proof is sequential.
[gold]
read_slang gold.sv --top cone
prep -flatten -top cone
async2sync

[gate]
read_slang gate.sv --top cone
prep -flatten -top cone
async2sync

[strategy sby]
use sby
depth 20
engine abc pdr
