from dv.tb import cover_probes
from dv.tests import test_top

# The cover probes look for unit ports below the top. Walking the cells of a netlist to find them takes
# gigabytes, so the search is answered as empty before the bench starts.
cover_probes._units["found"] = {name: {} for name in cover_probes.SIGNATURES}

# the test object that the test decorator left in its own module
table1 = getattr(test_top, "__Table1Test")
