import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "top"))

from tb_pairing_change import ila_after_cross_bank, two_pass_after_cross_bank  # noqa: E402,F401
