# Reference model hookup for the vector writer

import numpy as np

from plw_model import block, fetch

REG_RING_RD_PTR = 0x048


class ModelBlock:
    """Feeds the scenario's operations to the block model and hands back its outputs."""

    def __init__(self, list_max=block.LIST_MAX, queue_depth=block.OCC_QUEUE_DEPTH,
                 dec_cores=block.DEC_CORES):
        self.block = block.Block(queue_depth=queue_depth, list_max=list_max, dec_cores=dec_cores)
        self.buffer = fetch.new_buffer()
        self.reading = True
        self.taken = [0, 0, 0]

    def _check(self, what):
        if self.block.mismatches:
            raise AssertionError(f"{what}: case contradicts the model: {self.block.mismatches}")

    def write(self, addr, data, strb=0xF, dut_pslverr=None, flush_in_queue=None,
              abort_completed=None, abort_window=None):
        result = self.block.apb_write(addr, data, strb, dut_pslverr=dut_pslverr,
                                      flush_in_queue=flush_in_queue,
                                      abort_completed=abort_completed,
                                      abort_window=abort_window)
        self._check(f"write {addr:03x}")
        return int(result.pslverr)

    def read(self, addr):
        result = self.block.apb_read(addr)
        return result.data, int(result.pslverr), result.mask

    def irq(self):
        return int(self.block.irq())

    def load(self, base, rows):
        index = (base + np.arange(len(rows))) % fetch.BUFFER_BEATS
        self.buffer[index] = rows
        self.block.llr_buffer = self.buffer.copy()

    def drain(self):
        """Run every queued command; software then has read every record when reading is on."""
        self.block.drain()
        if self.reading:
            self.block.apb_write(REG_RING_RD_PTR, self.block.ring_records & 0xFFFF)

    def take(self):
        """Outputs made since the last call: (records, decisions, releases)."""
        b = self.block
        records = [r.words for r in b.records[self.taken[0]:]]
        decisions = [(d.wake, d.dormancy, d.dormancy_valid, d.window_tag, d.from_hit)
                     for d in b.decisions[self.taken[1]:]]
        releases = list(b.releases[self.taken[2]:])
        tags = [r.tag for r in b.records[self.taken[0]:]]
        self.taken = [len(b.records), len(b.decisions), len(b.releases)]
        return records, tags, decisions, releases

    def reset(self):
        self.block.reset()
        self.taken = [0, 0, 0]
