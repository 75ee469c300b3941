`verilator_config

// The small build indexes 8 channels with the 6-bit channel field that both
// ports carry; the ingress discards channels at or beyond NUM_CH, so the upper
// channel bits never reach a context index.
lint_off -rule UNUSEDSIGNAL -file "*" -match "Bits of signal are not used: '*ch*'[5:3]"

// Every module includes the shared constants and uses only some of them
lint_off -rule UNUSEDPARAM -file "*ipk_params.vh" -match "*"
