`verilator_config

// Every waiver names the rule, the file and the reason.

// The SQE field functions take the whole entry and return one field of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/unv_pkg.sv" -match "Bits of function variable are not used: 'sqe'*"

// unv_cmd: NQ is part of the fixed parameter list, and the queue ID width comes from the package
lint_off -rule UNUSEDPARAM -file "*rtl/cmd/unv_cmd.sv" -match "*'NQ'*"
// unv_cmd_decode: the issue stage keeps the whole decode record, whose check fields are spent
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmd/unv_cmd_issue.sv" -match "*'issue'*"
// unv_cmd_issue: the held fused Write and the FTL command source are whole decode records too
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmd/unv_cmd_issue.sv" -match "*'hold'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmd/unv_cmd_issue.sv" -match "*'out_rec'*"

// Package constants serve every unit and the testbenches, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/unv_pkg.sv"

// unv_buf: the ordering view reads only the write flag and word key of each queued request
lint_off -rule UNUSEDSIGNAL -file "*rtl/buf/unv_buf.sv" -match "*'request'*"

// unv_fw_bus: every firmware register is a dword, so byte lanes come from the write strobes
lint_off -rule UNUSEDSIGNAL -file "*rtl/fw/unv_fw_bus.sv" -match "*'s_fw_awaddr'[1:0]*"

// unv_qbase_if: queue bases are 4 KiB aligned (firmware refuses others), so their low bits are not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/unv_qbase_if.sv" -match "*'rsp_base'[11:0]*"

// Queue, context and chunk IDs keep their full-size widths in every build. In the reduced and
// formal builds they index smaller arrays, and each ID is range-checked where it enters the
// block (doorbell decode, firmware queue commands, the free list, the chunk allocator).
lint_off -rule WIDTHTRUNC -file "*" -match "Bit extraction of var*requires * bit index, not 8 bits*"
lint_off -rule WIDTHTRUNC -file "*" -match "Bit extraction of var*requires * bit index, not 5 bits*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "Bits of signal are not used: '*ctx'[9:*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "Bits of function variable are not used: 'ctx'[9:*"

// unv_ing_if: the PI unit finds block ends on the read stream in TUSER, so cfg_lba4k is not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/unv_ing_if.sv" -match "*'cfg_lba4k'*"

// unv_fifo: its occupancy outputs serve only the queues that are looked into, so the DMA's
// plain queues, and those of the completion unit, leave them open
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/*" -match "*empty reference: 'count'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/*" -match "*empty reference: 'entries'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/*" -match "*empty reference: 'entry_valid'"
// unv_dma: the segment queues give their room from their counts
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/unv_dma.sv" -match "*empty reference: 'full'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/cpl/*" -match "*empty reference: 'count'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/cpl/*" -match "*empty reference: 'entries'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/cpl/*" -match "*empty reference: 'entry_valid'"

// unv_fifo: the arbiter's CQ hold queue holds one entry a grant in flight, far below its depth,
// and is never looked into
lint_off -rule PINCONNECTEMPTY -file "*rtl/arb/unv_arb.sv" -match "*empty reference: '*'"

// unv_fifo: the fetch unit's issue, base and output queues are sized by their own counts and
// are never looked into
lint_off -rule PINCONNECTEMPTY -file "*rtl/fetch/unv_fetch*.sv" -match "*empty reference: '*'"

// unv_fifo: the translation unit's segment queue of two is never looked into
lint_off -rule PINCONNECTEMPTY -file "*rtl/xlat/unv_xlat.sv" -match "*empty reference: 'count'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/xlat/unv_xlat.sv" -match "*empty reference: 'entries'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/xlat/unv_xlat.sv" -match "*empty reference: 'entry_valid'"

// unv_grant_if: the contexts returned in one cycle never exceed NUM_CTX, so a build with
// fewer contexts reads only the low bits of the count
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/unv_grant_if.sv" -match "Bits of signal are not used: 'free_ctx'*"

// unv_clear_stage: a unit with no state of its own to clear in the first cycle of a clear, or
// on a function-level reset alone, leaves those copies of the clear open
lint_off -rule PINCONNECTEMPTY -file "*rtl/*" -match "*empty reference: 'clear_start'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/*" -match "*empty reference: 'clear_func'"
