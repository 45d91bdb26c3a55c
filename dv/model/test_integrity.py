import unittest

from mdk_integrity import IntegrityBlock
from mdk_model import EVT_FREE_CORRUPT, prefetch_row
from mdk_tables import FULL
import test_model
from test_model import good_calls


class ScrubTest(unittest.TestCase):
    setUp = test_model.BlockTest.setUp
    record = test_model.BlockTest.record

    def sample_record(self, index1=0):
        return self.record(good_calls(self.index1[index1][1]), good_calls(self.index2[0][1]))[0]

    def run_block(self, records, upsets, free=(0x40000, 0x50000, 0x60000)):
        block = IntegrityBlock(self.config, self.barcodes, self.pairs, free)
        block.upsets = upsets
        block.run([beat for record in records for beat in record])
        block.check_invariants()
        return block

    def test_context_finding_closes_chunk_and_reopens(self):
        # fill bit 2: ten beats read as fourteen
        block = self.run_block([self.sample_record() for _ in range(3)],
                               {2: [("scrub_context", 100, 36 + 2)]})
        self.assertEqual(block.completions(), [(100 | (1 << 16), 0x40000, 2 << 16, 448)])
        third = block.records[2]
        self.assertEqual((third.context, third.outcome, third.address), (100, 0, 0x50000))
        self.assertEqual(block.error_log(), [(7, 100, 0)])
        self.assertEqual(block.totals.quarantined, 0)

    def test_counter_finding_posts_row_and_restarts(self):
        block = self.run_block([self.sample_record() for _ in range(2)],
                               {1: [("scrub_counter", 100, 1)]})
        raw = 3 | (100 << 40) | (100 << 54)
        self.assertEqual(block.events()[0][:3], (0x2 | (100 << 8), raw & 0xFFFFFFFF,
                                                 (raw >> 32) & 0xFFFFFFFF))
        self.assertEqual(block.counters.rows[100], [1, 0, 0, 0, 100, 100])
        self.assertEqual(block.records[1].context, 100)
        self.assertEqual(block.error_log(), [(8, 100, 0)])

    def test_unread_bucket_logged_per_finding(self):
        block = self.run_block([self.sample_record()], {0: [("scrub_bucket", 2, 700, 2)]})
        self.assertEqual(block.error_log(), [(4, (2 << 10) | 700, 0)] * 2)
        self.assertEqual(block.records[0].context, 100)

    def test_read_bucket_found_by_scrub_then_lookups(self):
        bucket, _ = self.barcodes.tables[0].candidate(0, 0)
        block = self.run_block([self.sample_record() for _ in range(3)],
                               {1: [("scrub_bucket_read", 0, bucket, 0, 5)]})
        self.assertEqual(block.error_log(), [(4, bucket, 0), (4, bucket, 1), (4, bucket, 2)])
        self.assertEqual([record.context for record in block.records],
                         [100, FULL.quarantine, FULL.quarantine])

    def test_prefetch_finding_and_discard(self):
        # the second sample's chunk is the upset row, so it takes the third
        block = self.run_block([self.sample_record(0), self.sample_record(1)],
                               {0: [("scrub_prefetch", 1, 20)]})
        self.assertEqual(block.records[1].address, 0x60000)
        self.assertEqual(block.error_log(), [(11, 1, 0), (11, 1, 0)])
        row = prefetch_row(0x50000) ^ (1 << 20)
        self.assertEqual(block.events(), [(EVT_FREE_CORRUPT, row & 0xFFFFFFFF, row >> 32, 0)])


if __name__ == "__main__":
    unittest.main()
