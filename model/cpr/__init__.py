from .model import run  # noqa: F401
