"""Drift table read-back and the spy window's unused blocks."""

import numpy as np
import pyuvm

from fsymodel import drift as DR

from fsy_env import SLVERR, FsyTest
from table_loader import TableLoader

# First and last word of each unused span of the spy window
SPY_UNUSED_SPANS = [(0x85020, 0x85FFC), (0x86084, 0x86FFC), (0x87000, 0x87FFC)]


@pyuvm.test()
class test_drift_tables_read_back(FsyTest):
    """Both mask banks read their reset crossings and distances, and bank 1 reads what was written."""

    SEED = 61

    async def body(self):
        rng = np.random.default_rng(self.SEED)
        loader = TableLoader(self)
        waited = await self.wait_init()
        self.logger.info(f"STATUS.INIT_DONE after {waited} cycles of polling")

        # Read the reset values of both banks
        nominal, distance = DR.default_tables(self.build)
        for bank in (0, 1):
            read_nominal, read_distance = await loader.read_drift(bank)
            assert read_nominal == nominal.tolist(), f"bank {bank} nominal crossings {read_nominal}"
            assert read_distance == distance.tolist(), f"bank {bank} distance table {read_distance}"
            self.logger.info(f"bank {bank} reads the reset crossings and distances")

        # Write the shadow bank and read it back
        written_nominal = rng.integers(-16, 16, (self.build.slopes, len(nominal[0]))).tolist()
        written_distance = rng.integers(0, 16, len(distance)).tolist()
        await loader.load_drift(1, written_nominal, written_distance)
        read_nominal, read_distance = await loader.read_drift(1)
        assert read_nominal == written_nominal, f"bank 1 nominal crossings {read_nominal}"
        assert read_distance == written_distance, f"bank 1 distance table {read_distance}"
        self.logger.info(f"bank 1 reads back {loader.writes} written words")

        # Check that bank 0 kept its values
        read_nominal, read_distance = await loader.read_drift(0)
        assert read_nominal == nominal.tolist() and read_distance == distance.tolist(), \
            "a write into bank 1 changed bank 0"
        self.logger.info("bank 0 unchanged")


@pyuvm.test()
class test_spy_unused_blocks(FsyTest):
    """Each unused block of the spy window, and the halo and cluster blocks past their rows, reads
    zero with SLVERR and refuses writes."""

    async def body(self):
        await self.wait_init()
        for span in SPY_UNUSED_SPANS:
            for address in span:
                value, response = await self.bus.read(address)
                assert (value, response) == (0, SLVERR), \
                    f"read of {address:#x} gave {value:#x} response {response}"
                assert await self.bus.write(address, 0xFFFFFFFF) == SLVERR, f"write to {address:#x}"
        self.logger.info(f"spy spans {', '.join(f'{a:#x}-{b:#x}' for a, b in SPY_UNUSED_SPANS)} unmapped")
