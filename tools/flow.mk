# Tool bindings for the Makefile; every command of the simulator, synthesis,
# router and equivalence checker is reached through this file

TEST_RUNNER := tools/run_tests.sh
ELAB_CHECK := tools/elab.sh
TOOL_VERSIONS := tools/versions.sh
SYNTH := tools/synth.sh
PNR := tools/pnr.sh
GATESIM := tools/gatesim.sh
SIZE := tools/size.sh
