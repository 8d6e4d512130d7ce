# global routing of the whole cluster overflowed in the narrow channels beside
# the data TCM banks, where a 2 um halo left about 4 um between macros for the
# wires to their pins. Each macro keeps 10 um clear on every side instead, the
# platform's own default, which also keeps cells out of those channels.
export MACRO_PLACE_HALO = 10 10

# the standard cells take only about a quarter of the free core area, so the
# overflow came from cells packed to the target density around the macros. A
# lower density spreads them over more routing tracks, and a larger core widens
# the gaps that the macro placer leaves between the four cores' banks.
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.50

# the detailed routes of the whole cluster took up to 26 ps of hold slack at
# the fast corner (on the AXI4 write data ports), more than twice what they
# take in the core, so hold is repaired with 35 ps to spare here.
export HOLD_SLACK_MARGIN = 35
