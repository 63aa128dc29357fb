from .config import Config
from .crc import crc32_words
from .fields import Candidate, pack
from .model import ApbAccess, AvpModel
from .numeric import standard_cdf_table
from .region import Record, process_region

__all__ = [
    "ApbAccess", "AvpModel", "Candidate", "Config", "Record",
    "crc32_words", "pack", "process_region", "standard_cdf_table",
]
