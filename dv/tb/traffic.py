from dv.gen.keys import key_at_corner, key_beside_rule, key_in_rule, key_outside_corner, random_key

MIN_FRAME = 64
MAX_FRAME = 9600
NEAR_MAKERS = (key_in_rule, key_in_rule, key_at_corner, key_beside_rule, key_outside_corner)


def frame_length(rng):
    return MIN_FRAME if rng.random() < 0.5 else rng.randint(MIN_FRAME, MAX_FRAME)


# `rules` and `focus` may be replaced while traffic runs, for instance to keep probing the rules that
# updates have just touched.
class RuleKeys:
    def __init__(self, rules, hit_ratio=0.7, focus=None, focus_ratio=0.0):
        self.rules = list(rules)
        self.hit_ratio = hit_ratio
        self.focus = list(focus or [])
        self.focus_ratio = focus_ratio

    def __call__(self, rng):
        draw = rng.random()
        if self.focus and draw < self.focus_ratio:
            key = rng.choice(NEAR_MAKERS)(rng.choice(self.focus), rng)
        elif self.rules and draw < self.focus_ratio + self.hit_ratio:
            key = rng.choice(NEAR_MAKERS)(rng.choice(self.rules), rng)
        else:
            key = random_key(rng)
        return key, frame_length(rng)


# Keys inside the given rules only. Each key is remembered with its rule, so that a test can check
# answers of its own beside the model's.
class InRuleKeys:
    def __init__(self, rules):
        self.rules = list(rules)
        self.rule_of = {}

    def __call__(self, rng):
        rule = rng.choice(self.rules)
        key = key_in_rule(rule, rng)
        self.rule_of[key] = rule
        return key, MIN_FRAME
