# Deliberate test bug M33 changes "rounded > MAX" to ">=". At equality both
# branches return MAX, so the function is unchanged.
[gold]
read_slang -DFD_LANES=8 ../../../rtl/fd_pkg.sv gold.sv --top cone
prep -top cone

[gate]
read_slang -DFD_LANES=8 ../../../rtl/fd_pkg.sv gate.sv --top cone
prep -top cone

[strategy sat]
use sat
depth 1
