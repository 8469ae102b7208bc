`verilator_config
// Every waiver below has the reason on the comment line right above it.

// The base build has no collective detection unit, so its geometry client and bank reads have no user.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_top.v" -match "*'geo_rd_*"
// The base build has no collective detection unit, so the CD jobs that sched starts have no user.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_top.v" -match "*'cd_job_*"
// The base build has no collective detection unit, so det's cell means have no user.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_top.v" -match "*'cd_mean_*"
// The base build has no collective detection unit, so ncacc's scan read data has no user.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_top.v" -match "*'cd_bank_rd_data'*"
// The base build has no collective detection unit, so sched's ready for its result words has no user.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_top.v" -match "*'cd_res_ready'*"

// The transform reads the fill first flag only in its bound checker, which checks its alignment.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_fft.v" -match "*'s_fill_first'*"

// The latency constant is read by the bound checker only.
lint_off -rule UNUSEDPARAM -file "*rtl/brq_fft.v" -match "*'LATENCY'*"
// The cache phase constant is read by the bound checker only.
lint_off -rule UNUSEDPARAM -file "*rtl/brq_fft.v" -match "*'SPEC_PHASE'*"

// Phase offsets are integers, and only their low nine bits count within a slot.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_fft.v" -match "*'offset'*"

// The scaled butterfly drops bit 0 of its 17-bit sum by design.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_fft_bf.v" -match "*'total'*"

// The base build has no CD job flow, so cd's geometry events have no user in the scheduler.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched.v" -match "*'geo_done_*"
// The base build launches no scan slot and counts none at ncacc.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched.v" -match "*'scan_*"
// The base build keeps no grid words, cell or scan count of a validated job.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched.v" -match "*'val_*"
// The base build writes no CD peaks, so their end has no user.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched.v" -match "*'peaks_*"
// CD descriptor words carry reserved bits and fields that only cd reads.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched_cd_check.v" -match "*'g?'*"
// Only the kind, context, job and first-block fields of a tag count a CD job's slots.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched_cd.v" -match "*_tag'*"

// The scheduler checks fold's head tag only in its bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched.v" -match "*'fold_blk_tag'*"

// Completion needs only the kind, context, job and last-block fields of the tag.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched.v" -match "*'blk_done_tag'*"

// Descriptor words carry reserved bits that no field uses.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched_check.v" -match "*'word_data'*"
// Words 0 and 1 of a descriptor carry reserved bits that no field uses.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched_ctx.v" -match "*'word_data'*"
// Cell and satellite words carry reserved bits that no field uses.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched_grant.v" -match "*'st_rdata'*"
// Satellite words carry reserved bits that no field uses.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched_resv.v" -match "*'st_rdata'*"

// The low bit of a job number picks the job slot; the whole number travels in the tag.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched.v" -match "*'blk_done_num'*"
// The low bit of the head's job number picks the job slot.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched_launch.v" -match "*'head_num'*"
// The low bit of a queued job number picks the job slot.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched_launch.v" -match "*'entry_num'*"
// The low bit of the result's job number picks the job slot.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched_write.v" -match "*'res_job'*"
// A record ring holds at most 256 records, so the writer reads the low byte of each ring head.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched_write.v" -match "*'rring_head'*"
// Queue entries are read whole, and only some tag fields decide drops.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched_launch.v" -match "*'drop_tag'*"
// Queue entries are read whole, and only the context and job decide occupancy.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_sched_launch.v" -match "*'entry_tag'*"
