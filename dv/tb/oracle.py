from dv.model import Model
from dv.model.validate import BUILD_NOW


class HostModel:
    def __init__(self, cfg, inject_en=False, cpl_size_log2=8, build=BUILD_NOW, ovf_check="secded"):
        self.cfg = cfg
        self.inject_en = inject_en
        self.cpl_size_log2 = cpl_size_log2
        self.build = build
        self.ovf_check = ovf_check
        self.reset()

    def reset(self):
        self.model = Model(self.cfg, build=self.build, inject_en=self.inject_en, cpl_size_log2=self.cpl_size_log2,
                           ovf_check=self.ovf_check)

    def set_inject(self, enabled):
        self.inject_en = enabled
        self.model.inject_en = enabled

    # only before the first command, because the model restarts
    def set_build(self, build, ovf_check=None):
        self.build = build
        if ovf_check is not None:
            self.ovf_check = ovf_check
        self.reset()

    @property
    def tokens(self):
        return len(self.model.tokens)

    # the token index of each completion whose command issued a token, else None
    def submit(self, raw, bus_error=False):
        before = len(self.model.tokens)
        completions = self.model.submit(raw, bus_error=bus_error)
        positions = self.model.positions[len(self.model.positions) - len(completions):]
        return completions, len(self.model.tokens) - before, positions

    def answer(self, key, stamp, lane=0):
        return self.model.expect(key, stamp, lane).verdict()

    def answers(self, keys, stamps, lane=0):
        return [expect.verdict() for expect in self.model.expect_many(keys, stamps, lane)]

    def expects(self, keys, stamps, lane=0):
        return self.model.expect_many(keys, stamps, lane)

    def explain(self, key, stamp, lane=0):
        return str(self.model.expect(key, stamp, lane))
