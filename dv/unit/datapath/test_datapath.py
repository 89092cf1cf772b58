import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.ydm_runner import RTL, run  # noqa: E402

PRIMS = [RTL / "pkg/ydm_pkg.sv", RTL / "pkg/ydm_ecc_pkg.sv", RTL / "prim/ydm_fifo.sv",
         RTL / "prim/ydm_fifo_head.sv", RTL / "prim/ydm_rr_arb.sv", RTL / "prim/ydm_ram_1r1w.sv"]


def test_datapath():
    sources = PRIMS + [RTL / "chan/ydm_ecc_dec.sv", RTL / "chan/ydm_ecc_read_check.sv",
                       RTL / "chan/ydm_phy_if.sv", RTL / "chan/ydm_wrdata.sv",
                       RTL / "chan/ydm_rdret.sv", HERE / "ydm_datapath_harness.sv"]
    run("datapath", "ydm_datapath_harness", "datapath_tests", sources=sources,
        parameters={"NUM_PORTS": 3, "WRQ_DEPTH": 24}, test_dir=HERE)


def test_port_arb():
    sources = PRIMS + [RTL / "chan/ydm_port_arb.sv", HERE / "ydm_port_arb_harness.sv"]
    run("datapath_port_arb", "ydm_port_arb_harness", "port_arb_tests", sources=sources,
        parameters={"NUM_PORTS": 6, "CHANNEL_INDEX": 1}, test_dir=HERE)
