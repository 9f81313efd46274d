# =============================================================================
# records.py : output records as exact 64-bit beats
# =============================================================================

from dataclasses import dataclass, field

from . import code
from . import decoder

# -----------------------------------------------------------------------------
# Record types
# -----------------------------------------------------------------------------
REC_CODEWORD  = 0
REC_DROPPED   = 1
REC_TRUNCATED = 2
REC_HDR_ERROR = 3


@dataclass
class Record:
    rec_type:        int
    m_code:          int = 0
    rate_code:       int = 0
    cw_num:          int = 0
    burst_num:       int = 0
    crc_ok:          bool = False
    overflow:        bool = False
    early:           bool = False
    iterations:      int = 0
    ns:              int = 0
    nb:              int = 0
    data:            list = field(default_factory=list)
    last_slot_cycle: int = -1
    latency_limit:   int = 0

    def status(self):
        """Status beat as a 64-bit value."""
        codeword = self.rec_type == REC_CODEWORD
        value = self.rec_type & 0xF
        value |= int(codeword and self.crc_ok) << 4
        value |= int(self.overflow) << 5
        value |= int(codeword and self.early) << 6
        value |= ((self.iterations if codeword else 0) & 0xF) << 8
        value |= (self.m_code & 3) << 12
        value |= (self.rate_code & 3) << 14
        value |= (self.cw_num & 0x7F) << 16
        value |= (self.burst_num & 0xFF) << 24
        if codeword:
            value |= (self.nb & 0xFFFF) << 32
            value |= (self.ns & 0xFFFF) << 48
        return value

    def beats(self):
        """(tuser, tlast, tdata) of every beat of the record."""
        if self.rec_type != REC_CODEWORD:
            return [(1, 1, self.status())]
        out = [(1, 0, self.status())]
        for index, word in enumerate(self.data):
            out.append((0, int(index == len(self.data) - 1), word))
        return out


def codeword_record(burst_num, cw_num, m_code, rate_code, result, ns, nb, last_slot_cycle=-1):
    """Codeword record from one row of a decoder result."""
    words = code.data_words(rate_code)
    return Record(
        rec_type=REC_CODEWORD,
        m_code=m_code,
        rate_code=rate_code,
        cw_num=cw_num,
        burst_num=burst_num,
        crc_ok=bool(result["crc_ok"]),
        early=bool(result["early"]),
        iterations=int(result["iterations"]),
        ns=ns,
        nb=nb,
        data=decoder.pack_words(result["data"], words),
        last_slot_cycle=last_slot_cycle,
    )


# -----------------------------------------------------------------------------
# Expected stream file
# -----------------------------------------------------------------------------
def write_expected(path, sections):
    """Write the expected stream as sections of records, one per epoch.

    sections is a list of (epoch, cuttable, records). A cuttable section may
    be cut short at any beat by an i_rst_n in mid-run.
    """
    index = 0
    with open(path, "w") as out:
        for epoch, cuttable, records in sections:
            out.write(f"S {epoch} {int(cuttable)}\n")
            for record in records:
                beats = record.beats()
                out.write(f"R {index} {record.last_slot_cycle} {len(beats)}"
                          f" {record.latency_limit}\n")
                for tuser, tlast, tdata in beats:
                    out.write(f"B {tuser} {tlast} {tdata:016x}\n")
                index += 1
