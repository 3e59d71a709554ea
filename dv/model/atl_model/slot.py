from dataclasses import dataclass, field

import numpy as np

from . import bch
from . import coreset as coreset_module
from . import decoder, polar, receiver, tables, uci

NOT_FOUND = 0
FOUND = 1
SKIPPED = 2
BUDGET = 3
INVALID = 4
LLR_MISSING = 5
DESC_ERROR = 6

TABLE_MAX = 64
AL_COUNT = 5  # AL codes 0 to 4, AL 1 to 16
LSIZE_CODES = {2: 1, 4: 2, 8: 3}
FOUND_MAP_AL16_CCES = 8

# PBCH jobs
PBCH_NUM = 2
PBCH_ROW_BASE = 64  # record row of PBCH job 0
PBCH_A = 32
PBCH_E = 864
PBCH_AL = 3  # scheduled and escalated as an AL 8 job
PBCH_CCES = 1 << PBCH_AL
PBCH_FIRST_MAX = coreset_module.STORE_CCES - PBCH_CCES
PBCH_FLOOR_RESET = 864

# UCI jobs
UCI_NUM = 16
UCI_ROW_BASE = 66  # record row of UCI job 0
UCI_COUNT_MASK = 0xFF


def job_key(descriptor):
    """Entries with equal keys are merged into one decode."""
    return (descriptor.coreset, descriptor.first_cce, descriptor.al, descriptor.a,
            descriptor.c_init)


def lsize_from_code(code):
    return {1: 2, 2: 4, 3: 8}.get(code & 3, 8)


@dataclass
class Descriptor:
    coreset: int
    first_cce: int
    al: int  # code, 0 to 4 for AL 1 to 16
    a: int
    c_init: int
    rnti_mask: int
    ss: int = 0

    def pack(self):
        return (
            (self.coreset & 0x3)
            | (self.first_cce & 0x7F) << 8
            | (self.al & 0x7) << 16
            | (self.a & 0xFF) << 24
            | (self.c_init & 0x7FFFFFFF) << 32
            | (self.rnti_mask & 0xFF) << 64
            | (self.ss & 0xF) << 72
        )

    @property
    def cces(self):
        return 1 << self.al


@dataclass
class PbchJob:
    enable: int = 0
    first_cce: int = 0
    cell_id: int = 0
    phase: int = 0  # scrambling phase v
    lmax64: int = 0  # L_max class, 1 for 64
    lsize: int = 0  # register code, 0 means L = 8

    def register(self):
        return (
            (self.enable & 1)
            | (self.lsize & 3) << 1
            | (self.lmax64 & 1) << 3
            | (self.phase & 7) << 4
            | (self.first_cce & 0x7F) << 8
            | (self.cell_id & 0x3FF) << 16
        )


@dataclass
class UciDescriptor:
    first_cce: int
    e: int
    a: int
    lsize: int = 0  # code, 0 means L = 8

    def pack(self):
        return (
            (self.first_cce & 0x7F)
            | (self.e & 0x3FFF) << 8
            | (self.a & 0xFF) << 24
            | (self.lsize & 0x3) << 32
        )


def pbch_row(index):
    return PBCH_ROW_BASE + index


def is_pbch_row(row):
    return PBCH_ROW_BASE <= row < UCI_ROW_BASE


def uci_row(index):
    return UCI_ROW_BASE + index


def is_uci_row(row):
    return row >= UCI_ROW_BASE


@dataclass
class SlotConfig:
    half: int = 0
    et: int = 0
    esc: int = 0
    esc_threshold: list = field(default_factory=lambda: [0] * AL_COUNT)  # by AL code, from L = 2
    esc_threshold_l4: list = field(default_factory=lambda: [0] * AL_COUNT)  # from L = 4
    ss_lsize: list = field(default_factory=lambda: [0] * 16)
    rnti: list = field(default_factory=lambda: [0] * 8)
    expected: list = field(default_factory=lambda: [0] * 8)
    coresets: list = field(default_factory=lambda: [coreset_module.Coreset()] * 4)
    table_addr: int = 0x1000
    result_addr: int = 0x8000
    table_count: int = 0
    seq: int = 1
    pbch: list = field(default_factory=lambda: [PbchJob() for _ in range(PBCH_NUM)])
    pbch_floor: int = PBCH_FLOOR_RESET
    uci_addr: int = 0x4000
    uci_count: int = 0  # NS_UCI_COUNT as written
    uci: list = field(default_factory=list)  # UCI table, descriptor u at uci_addr + 16u
    uci_desc_error: set = field(default_factory=set)  # UCI jobs whose descriptor read fails

    def pbch_rows(self):
        return [pbch_row(index) for index, job in enumerate(self.pbch) if job.enable & 1]

    def uci_jobs(self):
        """UCI count of the slot context, clamped to 16."""
        return min(self.uci_count & UCI_COUNT_MASK, UCI_NUM)

    def uci_rows(self):
        return [uci_row(index) for index in range(self.uci_jobs())]

    def table_overrun(self):
        """TABLE_OVERRUN raised and CNT_TABLE_OVERRUN counted once by the start."""
        return ((self.table_count & 0xFF) > TABLE_MAX
                or (self.uci_count & UCI_COUNT_MASK) > UCI_NUM)

    def descriptor_addresses(self):
        """Beat addresses of the slot's descriptor reads, the UCI table first."""
        uci_base = self.uci_addr & ~0xF
        table_base = self.table_addr & ~0xF
        return ([uci_base + 16 * index for index in range(self.uci_jobs())]
                + [table_base + 16 * entry for entry in range(min(self.table_count & 0xFF,
                                                                    TABLE_MAX))])

    def ss_lsize_register(self):
        value = 0
        for ss, code in enumerate(self.ss_lsize):
            value |= (code & 3) << (2 * ss)
        return value


@dataclass
class Record:
    entry: int
    status: int
    a: int
    seq: int
    payload: np.ndarray = None
    rnti_idx: int = 0
    escalated: int = 0
    lsize: int = 0  # code 1 to 3, 0 when not decoded
    metric: int = 0
    rnti: int = 0
    pbch: int = 0
    llr_sum: int = 0  # up to 18 bits, bits 17:16 go to llr_sum_hi
    uci: int = 0

    @property
    def llr_sum_hi(self):
        return (self.llr_sum >> 16) & 0x3

    def pack(self):
        value = 0
        if self.payload is not None:
            for index in np.flatnonzero(self.payload):
                value |= 1 << int(index)
        value |= (self.pbch & 1) << 140
        value |= (self.uci & 1) << 141
        value |= (self.status & 0xF) << 144
        value |= (self.rnti_idx & 0x7) << 148
        value |= (self.escalated & 1) << 151
        value |= (self.lsize & 3) << 152
        value |= (self.entry & 0x3F) << 154
        value |= (self.metric & 0xFFFF) << 160
        value |= (self.a & 0xFF) << 192
        value |= (self.seq & 0xFF) << 208
        value |= self.llr_sum_hi << 216
        value |= (self.rnti & 0xFFFF) << 224
        value |= (self.llr_sum & 0xFFFF) << 240
        return value

    def status_word(self):
        """The word pushed into the status FIFO after the record's write response."""
        return (
            (self.entry & 0x3F)
            | (self.status & 0xF) << 6
            | (self.rnti_idx & 0x7) << 10
            | (self.pbch & 1) << 13
            | (self.uci & 1) << 14
            | (self.seq & 0xFF) << 16
            | 1 << 31
        )


FOUND_CAUSE_BITS = {"DCI_FOUND": 1, "PBCH_FOUND": 10, "UCI_FOUND": 11}


def found_cause(record):
    """Cause and counter raised by the write response of a record, None unless FOUND."""
    if record.status != FOUND:
        return None
    if record.uci:
        return "UCI_FOUND"
    return "PBCH_FOUND" if record.pbch else "DCI_FOUND"


def found_counts(records):
    """CNT_DCI_FOUND, CNT_PBCH_FOUND and CNT_UCI_FOUND increments of a slot's records."""
    counts = dict.fromkeys(FOUND_CAUSE_BITS, 0)
    for record in records.values():
        cause = found_cause(record)
        if cause is not None:
            counts[cause] += 1
    return counts


CYCLES_FIELD = ((1 << 16) - 1) << 176
RECORD_COMPARE_MASK = ((1 << 256) - 1) ^ CYCLES_FIELD


class LlrStore:
    """Both halves of the CCE-indexed store, 6-bit LLRs, with written maps."""

    def __init__(self):
        shape = (2, coreset_module.STORE_CCES, coreset_module.REGS_PER_CCE,
                 coreset_module.LLRS_PER_REG)
        self.values = np.zeros(shape, dtype=np.int64)
        self.written = np.zeros((2, coreset_module.STORE_CCES), dtype=bool)

    def write(self, half, cce, llrs):
        saturated = receiver.saturate_store(llrs)
        self.values[half, cce] = saturated.reshape(coreset_module.REGS_PER_CCE, -1)
        self.written[half, cce] = True

    def release(self, half):
        self.written[half] = False


@dataclass
class Job:
    entries: list
    store_cce: int
    al: int
    a: int
    c_init: int
    mask: int
    lsize: int
    escalate: bool
    code: polar.Code
    chan: np.ndarray
    pbch: int = None  # PBCH job index, None for a table job
    cell_id: int = 0
    lmax64: int = 0
    llr_sum: int = 0
    below_floor: bool = False
    uci: int = None  # UCI job index, None for other jobs


# ENTRY CHECKS AND MERGING

def entry_status(config, descriptor, store):
    if descriptor.al > 4 or not tables.A_MIN <= descriptor.a <= tables.A_MAX:
        return INVALID
    if descriptor.a + tables.CRC_WIDTH > 108 * descriptor.cces or descriptor.rnti_mask == 0:
        return INVALID
    geometry = config.coresets[descriptor.coreset]
    if not geometry.valid_geometry() or descriptor.first_cce + descriptor.cces > geometry.cce_count:
        return INVALID
    first = geometry.store_base + descriptor.first_cce
    if not store.written[config.half, first : first + descriptor.cces].all():
        return LLR_MISSING
    return None


def pbch_status(config, job, store):
    if job.first_cce > PBCH_FIRST_MAX:
        return INVALID
    if not store.written[config.half, job.first_cce : job.first_cce + PBCH_CCES].all():
        return LLR_MISSING
    return None


def build_pbch_jobs(config, store):
    """Statuses of the enabled PBCH jobs that are not decoded, and the others as jobs."""
    statuses = {}
    jobs = []
    code = polar.construct(PBCH_A, PBCH_E)
    for index, programmed in enumerate(config.pbch):
        if not programmed.enable & 1:
            continue
        # The fields as the register holds them
        job = PbchJob(1, programmed.first_cce & 0x7F, programmed.cell_id & 0x3FF,
                      programmed.phase & 7, programmed.lmax64 & 1, programmed.lsize & 3)
        row = pbch_row(index)
        status = pbch_status(config, job, store)
        if status is not None:
            statuses[row] = status
            continue
        stored = receiver.pbch_gather(store.values[config.half], job.first_cce, PBCH_CCES)
        llr_sum = receiver.llr_magnitude_sum(stored)
        chan = receiver.rate_recover(
            code, receiver.pbch_descramble(stored, job.cell_id, job.phase))
        lsize = lsize_from_code(job.lsize)
        jobs.append(Job([row], job.first_cce, PBCH_AL, PBCH_A, job.cell_id, 1, lsize,
                        lsize == 2, code, chan, pbch=index, cell_id=job.cell_id,
                        lmax64=job.lmax64, llr_sum=llr_sum,
                        below_floor=llr_sum < (config.pbch_floor & 0xFFFF)))
    return statuses, jobs


def uci_status(config, index, store):
    """Outcome known before decoding, in the order DESC_ERROR, INVALID, LLR_MISSING."""
    if index in config.uci_desc_error:
        return DESC_ERROR
    descriptor = config.uci[index]
    code = uci.code_params(descriptor.a & 0xFF, descriptor.e & 0x3FFF)
    first = descriptor.first_cce & 0x7F
    if code.invalid or first + code.cces > coreset_module.STORE_CCES:
        return INVALID
    if not store.written[config.half, first : first + code.cces].all():
        return LLR_MISSING
    return None


def build_uci_jobs(config, store):
    """Statuses of the UCI jobs that are not decoded, and the others as jobs."""
    statuses = {}
    jobs = []
    for index in range(config.uci_jobs()):
        row = uci_row(index)
        status = uci_status(config, index, store)
        if status is not None:
            statuses[row] = status
            continue
        descriptor = config.uci[index]
        first = descriptor.first_cce & 0x7F
        code = uci.code_params(descriptor.a & 0xFF, descriptor.e & 0x3FFF)
        stored = receiver.pbch_gather(store.values[config.half], first, code.cces)[: code.e]
        chan, llr_sum = uci.recover(stored, code)
        jobs.append(Job([row], first, 0, code.a, 0, 1, lsize_from_code(descriptor.lsize),
                        False, code, chan[0], llr_sum=int(llr_sum[0]), uci=index))
    return statuses, jobs


def build_jobs(config, descriptors, store):
    """Entry, PBCH and UCI statuses known before decoding, and the slot's jobs: PBCH jobs,
    UCI jobs, then table jobs in table order."""
    count = min(config.table_count, TABLE_MAX)
    statuses, pbch_jobs = build_pbch_jobs(config, store)
    uci_statuses, uci_jobs = build_uci_jobs(config, store)
    statuses.update(uci_statuses)
    jobs = {}
    for entry in range(count):
        descriptor = descriptors[entry]
        status = entry_status(config, descriptor, store)
        if status is not None:
            statuses[entry] = status
            continue
        geometry = config.coresets[descriptor.coreset]
        store_cce = geometry.store_base + descriptor.first_cce
        key = job_key(descriptor)
        lsize = lsize_from_code(config.ss_lsize[descriptor.ss])
        if key not in jobs:
            gathered = coreset_module.gather(
                geometry, store.values[config.half], descriptor.first_cce, descriptor.cces
            )
            code = polar.construct(descriptor.a, 108 * descriptor.cces)
            chan = receiver.rate_recover(code, receiver.descramble(gathered, descriptor.c_init))
            jobs[key] = Job([], store_cce, descriptor.al, descriptor.a, descriptor.c_init, 0, 2,
                            False, code, chan)
        job = jobs[key]
        job.entries.append(entry)
        job.mask |= descriptor.rnti_mask
        job.lsize = max(job.lsize, lsize)
        job.escalate |= lsize == 2
    return statuses, pbch_jobs + uci_jobs + list(jobs.values())


def decode_order(jobs):
    """PBCH 0 and PBCH 1 first, the UCI jobs in UCI table order, then table jobs by
    descending AL and first entry."""
    def key(job):
        if job.pbch is not None:
            return (0, job.pbch)
        if job.uci is not None:
            return (1, job.uci)
        return (2, -job.al, job.entries[0])
    return sorted(jobs, key=key)


# SLOT PROCESSING

def decode_requests(config, jobs):
    """Every decode the slot may need, at the job's list size and at L = 8 if it can escalate."""
    requests = []
    for job in jobs:
        if job.below_floor:
            continue
        requests.append((job, job.lsize))
        if config.esc and job.escalate and job.lsize < 8:
            requests.append((job, 8))
    return requests


def run_uci_requests(items):
    """UCI items decoded per mother code size, in item order."""
    outcomes = [None] * len(items)
    sizes = [job.code.size for _, job, _ in items]
    for size in sorted(set(sizes)):
        members = [index for index, value in enumerate(sizes) if value == size]
        result = uci.decode_channels(
            np.stack([items[index][1].chan for index in members]),
            [items[index][1].code for index in members],
            [items[index][2] for index in members],
            [bool(items[index][0].et) for index in members])
        for column, index in enumerate(members):
            outcomes[index] = dict(
                found=bool(result.found[column]),
                rnti_idx=int(result.rnti_idx[column]),
                payload=result.payload[column].copy(),
                metric=int(result.metric[column]),
                esc_valid=bool(result.esc_valid[column]),
                esc_metric=int(result.esc_metric[column]),
            )
    return outcomes


def run_requests(items):
    """Decode (config, job, lsize) items in batches; results keyed by position."""
    if not items:
        return []
    uci_items = [index for index, (_, job, _) in enumerate(items) if job.uci is not None]
    if uci_items:
        others = [index for index in range(len(items)) if items[index][1].uci is None]
        outcomes = [None] * len(items)
        for index, outcome in zip(uci_items, run_uci_requests([items[i] for i in uci_items])):
            outcomes[index] = outcome
        for index, outcome in zip(others, run_requests([items[i] for i in others])):
            outcomes[index] = outcome
        return outcomes
    channels = [job.chan for _, job, _ in items]
    codes = [job.code for _, job, _ in items]
    lsizes = np.array([lsize for _, _, lsize in items])
    rntis = np.array([config.rnti for config, _, _ in items])
    masks = np.array([job.mask for _, job, _ in items])
    early = np.array([bool(config.et) for config, _, _ in items])
    pbch = np.array([job.pbch is not None for _, job, _ in items])
    result = decoder.decode_grouped(channels, codes, lsizes, rntis, masks, early_termination=early,
                                    pbch=pbch)
    return [
        dict(
            found=bool(result.found[index]),
            rnti_idx=int(result.rnti_idx[index]),
            payload=result.payload[index].copy(),
            metric=int(result.metric[index]),
            esc_valid=bool(result.esc_valid[index]),
            esc_metric=int(result.esc_metric[index]),
        )
        for index in range(len(items))
    ]


def escalates(config, job, outcome):
    thresholds = config.esc_threshold_l4 if job.lsize == 4 else config.esc_threshold
    return (not outcome["found"] and job.lsize < 8 and config.esc and job.escalate
            and outcome["metric"] < thresholds[job.al])


def budget_job_records(config, job, stop, outcome):
    """Records of a job that the budget stopped in its first decode (stop 1), in its second
    decode or before it (stop 2), or before it reached the decoder (stop 0)."""
    if stop and job.below_floor:
        raise ValueError("a budget stop in the decode of a PBCH job below the floor")
    if stop == 2 and job.uci is not None:
        raise ValueError("a budget stop in a second decode of a UCI job, which never escalates")
    if stop == 2 and not escalates(config, job, outcome):
        raise ValueError("a budget stop in the second decode of a job that does not escalate")
    lsize = {0: 0, 1: LSIZE_CODES[job.lsize], 2: LSIZE_CODES[8]}[stop]
    return [job_record(config, job, entry, BUDGET, escalated=int(stop == 2), lsize=lsize)
            for entry in job.entries]


def job_record(config, job, row, status, **fields):
    """Record of one row of a job. A PBCH or UCI row reports its job index as entry."""
    if job.uci is not None:
        return Record(job.uci, status, job.a, config.seq, uci=1, **fields)
    if job.pbch is None:
        return Record(row, status, job.a, config.seq, **fields)
    return Record(job.pbch, status, PBCH_A, config.seq, pbch=1, **fields)


def status_record(config, descriptors, row, status):
    """Record of a row that is not decoded for a reason known before decoding."""
    if is_uci_row(row):
        index = row - UCI_ROW_BASE
        a = 0 if status == DESC_ERROR else config.uci[index].a & 0xFF
        return Record(index, status, a, config.seq, uci=1)
    if is_pbch_row(row):
        return Record(row - PBCH_ROW_BASE, status, PBCH_A, config.seq, pbch=1)
    return Record(row, status, descriptors[row].a, config.seq)


def pbch_records(config, job, results):
    """Record of a PBCH job that reached its turn, keyed by its row."""
    row = job.entries[0]
    if job.below_floor:
        return {row: job_record(config, job, row, NOT_FOUND, llr_sum=job.llr_sum)}
    outcome = results[(id(job), job.lsize)]
    lsize = job.lsize
    escalated = 0
    if escalates(config, job, outcome):
        outcome = results[(id(job), 8)]
        lsize = 8
        escalated = 1
    payload = None
    if outcome["found"]:
        payload = bch.recover_payload(outcome["payload"][:PBCH_A], job.cell_id, job.lmax64)
    record = job_record(config, job, row, FOUND if outcome["found"] else NOT_FOUND,
                        payload=payload, escalated=escalated, lsize=LSIZE_CODES[lsize],
                        metric=outcome["metric"], llr_sum=job.llr_sum)
    return {row: record}


def uci_records(config, job, results):
    """Record of a UCI job that reached its turn, keyed by its row. It never escalates."""
    row = job.entries[0]
    outcome = results[(id(job), job.lsize)]
    found = outcome["found"]
    record = job_record(config, job, row, FOUND if found else NOT_FOUND,
                        payload=outcome["payload"][: job.a] if found else None,
                        lsize=LSIZE_CODES[job.lsize], metric=outcome["metric"],
                        llr_sum=job.llr_sum)
    return {row: record}


def finish_slot(config, descriptors, statuses, jobs, results, budget_stop=None):
    """Records of every entry, enabled PBCH job and UCI job keyed by row, given decode results
    keyed by (id(job), lsize). A budget stop (position in decode order, decode 0, 1 or 2) cuts
    the slot at that job. Positions count the PBCH jobs that are neither INVALID nor
    LLR_MISSING first, below the floor or not, then the UCI jobs that are decoded, then the
    table jobs."""
    count = min(config.table_count, TABLE_MAX)
    records = {}
    for row, status in statuses.items():
        records[row] = status_record(config, descriptors, row, status)

    found_map = np.zeros(coreset_module.STORE_CCES, dtype=bool)
    found_count = [0] * 8
    stopped = False
    for position, job in enumerate(decode_order(jobs)):
        cces = range(job.store_cce, job.store_cce + (1 << job.al))
        if budget_stop is not None and position >= budget_stop[0]:
            stop = budget_stop[1] if position == budget_stop[0] else 0
            outcome = results.get((id(job), job.lsize))
            for row, record in zip(job.entries, budget_job_records(config, job, stop, outcome)):
                records[row] = record
            continue
        if job.pbch is not None:
            records.update(pbch_records(config, job, results))
            continue
        if job.uci is not None:
            records.update(uci_records(config, job, results))
            continue
        if stopped or found_map[list(cces)].any():
            for entry in job.entries:
                records[entry] = Record(entry, SKIPPED, job.a, config.seq)
            continue

        outcome = results[(id(job), job.lsize)]
        lsize = job.lsize
        escalated = 0
        if escalates(config, job, outcome):
            outcome = results[(id(job), 8)]
            lsize = 8
            escalated = 1

        for entry in job.entries:
            own = (descriptors[entry].rnti_mask >> outcome["rnti_idx"]) & 1
            found = outcome["found"] and own
            records[entry] = Record(
                entry,
                FOUND if found else NOT_FOUND,
                job.a,
                config.seq,
                payload=outcome["payload"][: job.a] if found else None,
                rnti_idx=outcome["rnti_idx"] if found else 0,
                escalated=escalated,
                lsize=LSIZE_CODES[lsize],
                metric=outcome["metric"],
                rnti=config.rnti[outcome["rnti_idx"]] if found else 0,
            )

        if outcome["found"]:
            marked = (1 << job.al) if job.al < 4 else FOUND_MAP_AL16_CCES
            found_map[job.store_cce : job.store_cce + marked] = True
            found_count[outcome["rnti_idx"]] += 1
            watched = [k for k in range(8) if config.expected[k] > 0]
            if watched and all(found_count[k] >= config.expected[k] for k in watched):
                stopped = True

    assert sorted(records) == list(range(count)) + config.pbch_rows() + config.uci_rows()
    return records


def run_slots(slots, budget_stops=None):
    """Records of a list of (config, descriptors, store) slots, decoded in one batch, with an
    optional budget stop per slot (see finish_slot)."""
    prepared = []
    items = []
    for config, descriptors, store in slots:
        statuses, jobs = build_jobs(config, descriptors, store)
        prepared.append((statuses, jobs))
        for job, lsize in decode_requests(config, jobs):
            items.append((config, job, lsize))
    outcomes = run_requests(items)
    results = {(id(job), lsize): outcome for (_, job, lsize), outcome in zip(items, outcomes)}
    if budget_stops is None:
        budget_stops = [None] * len(slots)
    return [
        finish_slot(config, descriptors, statuses, jobs, results, stop)
        for (config, descriptors, _), (statuses, jobs), stop in zip(slots, prepared, budget_stops)
    ]
