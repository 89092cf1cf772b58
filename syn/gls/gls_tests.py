import sys
from pathlib import Path

import pyuvm

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "dv" / "tests"))

from traffic_tests import InitTraffic  # noqa: E402


@pyuvm.test()
class NetlistInitTraffic(InitTraffic):
    """InitTraffic on the netlist, with every read checked against the reference model.

    The queue consistency check reads RTL registers by name, which the netlist does not keep,
    so it is left out."""

    consistency = False
