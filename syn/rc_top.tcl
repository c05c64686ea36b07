source $::env(PLATFORM_DIR)/setRC.tcl

# The platform gives no figures for M8 and M9, which would make their wires free in every
# estimate before extraction. They take the figures of M7, whose narrower wire (32 nm
# against 40 nm) has the higher resistance. Sign-off reads the extracted parasitics.
set_layer_rc -layer M8 -resistance 1.25311E-02 -capacitance 1.47030E-01
set_layer_rc -layer M9 -resistance 1.25311E-02 -capacitance 1.47030E-01
