# Setup and hold are repaired once more on the extracted wires of the detailed routes, because the
# repair before routing works on estimated wires and can leave hold a few ps short at BC.
repair_routed_timing -hold_margin $::env(PNR_ROUTED_HOLD_MARGIN) -extract_args [list -ext_model_file $::env(RCX_RULES)]
