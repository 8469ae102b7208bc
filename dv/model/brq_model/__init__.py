from . import detect, fixed, words
from .engine import Capture, CodeEntry, CodeStore, ContextConfig, Engine, validate
from .job import JobResult, SpectrumCache, correlate_block, run_job
from .words import Cell, Descriptor, Satellite

__all__ = ["detect", "fixed", "words", "Capture", "CodeEntry", "CodeStore", "ContextConfig",
           "Engine", "validate", "JobResult", "SpectrumCache", "correlate_block", "run_job",
           "Cell", "Descriptor", "Satellite"]
