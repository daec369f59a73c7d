"""The closing verdict that the budget and the RTL image check share."""

import budget


def test_pass(capsys):
    assert budget.verdict([], [], "all met") == 0
    assert capsys.readouterr().out == "PASS: all met\n"


def test_miss_alone(capsys):
    assert budget.verdict(["low ratio"], [], "all met") == 3
    assert capsys.readouterr().out == "MISS: low ratio\n"


def test_failure(capsys):
    assert budget.verdict(["low ratio"], ["broken run"], "all met") == 1
    assert capsys.readouterr().out == "MISS: low ratio\nFAIL: broken run\n"
