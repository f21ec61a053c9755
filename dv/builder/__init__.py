from .builder import BuildError, BuildResult, Builder, Update
from .forest import Subtree, TreeImage, construct
from .hypersplit import Split, choose_split, weighted_median
