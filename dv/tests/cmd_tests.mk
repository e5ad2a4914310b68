# Command and layout controller unit tests

CMD_TB_FILES := rtl/psc_cmd_ctrl.f dv/tb/psc_tb_cmd_pkg.sv dv/tb/tb_cmd_ctrl.sv

# Directed cases, then random commands with backpressure, lagging builders and resets
TESTS += cmd_ctrl_a
cmd_ctrl_a_TOP := tb_cmd_ctrl
cmd_ctrl_a_FILES := $(CMD_TB_FILES)
cmd_ctrl_a_PARAMS := SURGERY_EN=1
cmd_ctrl_a_ARGS := +commands=3000 +reset_every=1000
cmd_ctrl_a_SEEDS := 1 2 3

TESTS += cmd_ctrl_b
cmd_ctrl_b_TOP := tb_cmd_ctrl
cmd_ctrl_b_FILES := $(CMD_TB_FILES)
cmd_ctrl_b_PARAMS := SURGERY_EN=0
cmd_ctrl_b_ARGS := +commands=3000 +reset_every=1000
cmd_ctrl_b_SEEDS := 1 2 3

# Command rounds at the horizon of 2^22 rounds ahead, across the wrap and behind reached rounds
TESTS += cmd_far_round
cmd_far_round_TOP := tb_cmd_ctrl
cmd_far_round_FILES := $(CMD_TB_FILES)
cmd_far_round_PARAMS := SURGERY_EN=1
cmd_far_round_ARGS := +tests=far_round

# Merges promoted at their rounds, with the records compared round by round with the commands
TESTS += cmd_merges_a
cmd_merges_a_TOP := tb_cmd_ctrl
cmd_merges_a_FILES := $(CMD_TB_FILES)
cmd_merges_a_PARAMS := SURGERY_EN=1
cmd_merges_a_ARGS := +tests=merges

TESTS += cmd_merges_b
cmd_merges_b_TOP := tb_cmd_ctrl
cmd_merges_b_FILES := $(CMD_TB_FILES)
cmd_merges_b_PARAMS := SURGERY_EN=0
cmd_merges_b_ARGS := +tests=merges

# Merges without SPLIT closed by the next MERGE or MEASURE after E, and the same pair at E + 1
TESTS += cmd_merge_no_split_a
cmd_merge_no_split_a_TOP := tb_cmd_ctrl
cmd_merge_no_split_a_FILES := $(CMD_TB_FILES)
cmd_merge_no_split_a_PARAMS := SURGERY_EN=1
cmd_merge_no_split_a_ARGS := +tests=merge_no_split

TESTS += cmd_merge_no_split_b
cmd_merge_no_split_b_TOP := tb_cmd_ctrl
cmd_merge_no_split_b_FILES := $(CMD_TB_FILES)
cmd_merge_no_split_b_PARAMS := SURGERY_EN=0
cmd_merge_no_split_b_ARGS := +tests=merge_no_split
