"""Port front end unit tests on Verilator."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.ydm_runner import RTL, run  # noqa: E402

SOURCES = [RTL / f for f in (
    "pkg/ydm_pkg.sv",
    "prim/ydm_fifo.sv",
    "prim/ydm_skid.sv",
    "prim/ydm_rr_arb.sv",
    "port/ydm_port_pkg.sv",
    "port/ydm_addr_map.sv",
    "port/ydm_port_split.sv",
    "port/ydm_port_tags.sv",
    "port/ydm_port_rseq.sv",
    "port/ydm_port_wstage.sv",
    "port/ydm_port_bresp.sv",
    "port/ydm_port.sv",
)] + [HERE / "tb_port.sv"]


@pytest.mark.parametrize("channels", [4, 2, 1])
def test_port(channels):
    run(f"port_c{channels}", "tb_port", "port_tests", sources=SOURCES,
        parameters={"PORT_INDEX": 1, "NUM_CHANNELS": channels}, test_dir=HERE, seed=1)
