from .bench import Agent, Bench, TestbenchError
from .env import EryEnv, EryTest
from .stream import KeySource, ReadyPattern, ResultMonitor
