# Unit strobe schedule

from fsymodel import share as SH

import pkg_layout

# Anchor trailer at the port to the release of a frame that waits for nothing
RELEASE_LAG = 8

# Suppressors' done to the pairers' done
PAIRER_STEPS = 7


# Count back from the model's send cycle, which is the last send beat, to the pairers' done and then
# forward to the compactor's done, so that a change of either step moves every unit strobe
def compactor_done(build):
    package = pkg_layout.load(build.name)
    send = SH.send_delay(build) - RELEASE_LAG
    return send - package["SEND_LAST_STEP"] + package["COMPACT_STEPS"]


def suppressors_done(build):
    return compactor_done(build) - pkg_layout.load(build.name)["COMPACT_STEPS"] - PAIRER_STEPS


def halo(build):
    return compactor_done(build) + pkg_layout.load(build.name)["HALO_DELAY"]
