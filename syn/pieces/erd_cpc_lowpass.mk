# Hold margin of erd_cpc_lowpass
# The flops that drive the low-pass lag macro directly met hold after the
# repair with nothing to spare, and the routed wires left them 1.6 ps short at
# BC, so the repair aims 20 ps above zero for this piece.
export HOLD_SLACK_MARGIN = 20
