# commands of the installed tools; the rest of the build names only these variables

# design read by synthesis: refuses latches, combinational loops, undriven and multiply driven nets
ELAB_CHECK := gatesyn lint --rules chip --no-latches

TOOL_COMMANDS := gatesyn poppy verilator slang python3

tools-check:
	@for tool in $(TOOL_COMMANDS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
