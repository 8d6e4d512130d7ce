[tasks]
choice_u2 pdr choice
exact_u2 pdr choice
cover_choice_u2 cover choice choicecover
choice_u3 pdr choice
exact_u3 pdr choice
cover_choice_u3 cover choice choicecover
choice_u4 pdr choice
exact_u4 pdr choice
cover_choice_u4 cover choice choicecover
issue_u2 pdr decode
fault_u2 pdr decode
miter_u2 induction decode
cover_decode_u2 cover decode decodecover
issue_u3 pdr decode
fault_u3 pdr decode
miter_u3 induction decode
cover_decode_u3 cover decode decodecover
issue_u4 pdr decode
fault_u4 pdr decode
miter_u4 induction decode
cover_decode_u4 cover decode decodecover

[options]
pdr: mode prove
induction: mode prove
induction: depth 6
cover: mode cover
choicecover: depth 12
decodecover: depth 8

[engines]
pdr: abc pdr
induction: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
choice_u2: read_slang --top pg_dup_choice_formal -G NUM_UNITS=2 -G DUP_EPOCH=1024 -G CHECK=0 pg_dup_choice_formal.sv pg_dup_choice.v
exact_u2: read_slang --top pg_dup_choice_formal -G NUM_UNITS=2 -G DUP_EPOCH=1024 -G CHECK=1 pg_dup_choice_formal.sv pg_dup_choice.v
cover_choice_u2: read_slang --top pg_dup_choice_formal -G NUM_UNITS=2 -G DUP_EPOCH=2 -G CHECK=2 pg_dup_choice_formal.sv pg_dup_choice.v
choice_u3: read_slang --top pg_dup_choice_formal -G NUM_UNITS=3 -G DUP_EPOCH=1024 -G CHECK=0 pg_dup_choice_formal.sv pg_dup_choice.v
exact_u3: read_slang --top pg_dup_choice_formal -G NUM_UNITS=3 -G DUP_EPOCH=1024 -G CHECK=1 pg_dup_choice_formal.sv pg_dup_choice.v
cover_choice_u3: read_slang --top pg_dup_choice_formal -G NUM_UNITS=3 -G DUP_EPOCH=2 -G CHECK=2 pg_dup_choice_formal.sv pg_dup_choice.v
choice_u4: read_slang --top pg_dup_choice_formal -G NUM_UNITS=4 -G DUP_EPOCH=1024 -G CHECK=0 pg_dup_choice_formal.sv pg_dup_choice.v
exact_u4: read_slang --top pg_dup_choice_formal -G NUM_UNITS=4 -G DUP_EPOCH=1024 -G CHECK=1 pg_dup_choice_formal.sv pg_dup_choice.v
cover_choice_u4: read_slang --top pg_dup_choice_formal -G NUM_UNITS=4 -G DUP_EPOCH=2 -G CHECK=2 pg_dup_choice_formal.sv pg_dup_choice.v
issue_u2: read_slang --top pg_dup_decode_formal -G NUM_UNITS=2 -G UNIT_OPS=6'h3f -G CHECK=0 pg_dup_decode_formal.sv pg_decode.v pg_dup_choice.v pg_router.v pg_scoreboard.v pg_operand_hazard.v pg_predecode.v pg_capability.v
fault_u2: read_slang --top pg_dup_decode_formal -G NUM_UNITS=2 -G UNIT_OPS=6'h3f -G CHECK=1 pg_dup_decode_formal.sv pg_decode.v pg_dup_choice.v pg_router.v pg_scoreboard.v pg_operand_hazard.v pg_predecode.v pg_capability.v
miter_u2: read_slang --top pg_dup_decode_formal -G NUM_UNITS=2 -G UNIT_OPS=6'h3f -G CHECK=2 pg_dup_decode_formal.sv pg_decode.v pg_dup_choice.v pg_router.v pg_scoreboard.v pg_operand_hazard.v pg_predecode.v pg_capability.v
cover_decode_u2: read_slang --top pg_dup_decode_formal -G NUM_UNITS=2 -G UNIT_OPS=6'h3f -G CHECK=3 pg_dup_decode_formal.sv pg_decode.v pg_dup_choice.v pg_router.v pg_scoreboard.v pg_operand_hazard.v pg_predecode.v pg_capability.v
issue_u3: read_slang --top pg_dup_decode_formal -G NUM_UNITS=3 -G UNIT_OPS=9'h1ef -G CHECK=0 pg_dup_decode_formal.sv pg_decode.v pg_dup_choice.v pg_router.v pg_scoreboard.v pg_operand_hazard.v pg_predecode.v pg_capability.v
fault_u3: read_slang --top pg_dup_decode_formal -G NUM_UNITS=3 -G UNIT_OPS=9'h1ef -G CHECK=1 pg_dup_decode_formal.sv pg_decode.v pg_dup_choice.v pg_router.v pg_scoreboard.v pg_operand_hazard.v pg_predecode.v pg_capability.v
miter_u3: read_slang --top pg_dup_decode_formal -G NUM_UNITS=3 -G UNIT_OPS=9'h1ef -G CHECK=2 pg_dup_decode_formal.sv pg_decode.v pg_dup_choice.v pg_router.v pg_scoreboard.v pg_operand_hazard.v pg_predecode.v pg_capability.v
cover_decode_u3: read_slang --top pg_dup_decode_formal -G NUM_UNITS=3 -G UNIT_OPS=9'h1ef -G CHECK=3 pg_dup_decode_formal.sv pg_decode.v pg_dup_choice.v pg_router.v pg_scoreboard.v pg_operand_hazard.v pg_predecode.v pg_capability.v
issue_u4: read_slang --top pg_dup_decode_formal -G NUM_UNITS=4 -G UNIT_OPS=12'hf6f -G CHECK=0 pg_dup_decode_formal.sv pg_decode.v pg_dup_choice.v pg_router.v pg_scoreboard.v pg_operand_hazard.v pg_predecode.v pg_capability.v
fault_u4: read_slang --top pg_dup_decode_formal -G NUM_UNITS=4 -G UNIT_OPS=12'hf6f -G CHECK=1 pg_dup_decode_formal.sv pg_decode.v pg_dup_choice.v pg_router.v pg_scoreboard.v pg_operand_hazard.v pg_predecode.v pg_capability.v
miter_u4: read_slang --top pg_dup_decode_formal -G NUM_UNITS=4 -G UNIT_OPS=12'hf6f -G CHECK=2 pg_dup_decode_formal.sv pg_decode.v pg_dup_choice.v pg_router.v pg_scoreboard.v pg_operand_hazard.v pg_predecode.v pg_capability.v
cover_decode_u4: read_slang --top pg_dup_decode_formal -G NUM_UNITS=4 -G UNIT_OPS=12'hf6f -G CHECK=3 pg_dup_decode_formal.sv pg_decode.v pg_dup_choice.v pg_router.v pg_scoreboard.v pg_operand_hazard.v pg_predecode.v pg_capability.v
choice: prep -top pg_dup_choice_formal
decode: prep -top pg_dup_decode_formal

[files]
rtl/include/pg_defs.vh
rtl/core/pg_dup_choice.v
rtl/core/pg_decode.v
rtl/core/pg_router.v
rtl/core/pg_scoreboard.v
rtl/core/pg_operand_hazard.v
rtl/core/pg_predecode.v
rtl/core/pg_capability.v
dv/formal/pg_dup_choice_formal.sv
dv/formal/pg_dup_decode_formal.sv
